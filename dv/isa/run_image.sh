#!/usr/bin/env bash
# ISA agreement run of one image: run_image.sh NAME SEED BUILD_DIR [+plusarg ...]
set -u
name=$1
seed=$2
build=$3
shift 3
top_dir=$(cd "$(dirname "$0")/../.." && pwd)
sim=${SIM:?SIM must name the simulator wrapper}
out="$build/$name"
cpu="rv64,h=true,svnapot=true,svpbmt=true,svinval=true,svadu=true,svade=true"
rm -rf "$out"
mkdir -p "$out"
cd "$top_dir" || exit 1

# Build the page-table image and the model's predictions
echo "$name: building image, seed $seed"
if ! "$sim" "$out/gen.log" dv/isa/isa_gen.f isa_gen "$seed" "+seed=$seed" "+out=$out" "$@" ||
  ! grep -q "^PASS isa_gen" "$out/gen.log"; then
  tail -n 20 "$out/gen.log"
  echo "FAIL $name: image generator"
  exit 1
fi

# Compile the runtime with the image
echo "$name: compiling the runtime"
if ! riscv64-unknown-elf-gcc -march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany -O2 \
  -Wall -Werror -ffreestanding -nostdlib -fno-builtin -Wl,--no-warn-rwx-segments \
  -T dv/isa/runtime/isa.ld -Idv/isa/runtime -o "$out/isa.elf" \
  dv/isa/runtime/start.S dv/isa/runtime/main.c "$out/case.c" >"$out/gcc.log" 2>&1; then
  cat "$out/gcc.log"
  echo "FAIL $name: runtime does not compile"
  exit 1
fi

# Run it in the ISA simulator, which stops through the virt test device
echo "$name: running in qemu-system-riscv64 -cpu $cpu"
timeout 120 qemu-system-riscv64 -M virt -cpu "$cpu" -m 1G -nographic -bios none \
  -kernel "$out/isa.elf" >"$out/simulator.txt" 2>&1
status=$?
if [ $status -ne 0 ] || ! grep -q "^isa runtime: done" "$out/simulator.txt"; then
  tail -n 5 "$out/simulator.txt"
  echo "FAIL $name: simulator run ended with status $status"
  exit 1
fi

# Compare every access
if python3 dv/isa/compare.py "$out/expected.txt" "$out/simulator.txt" "$out/accesses.txt"; then
  echo "PASS $name"
else
  echo "FAIL $name: the model and the ISA simulator disagree"
  exit 1
fi
