[tasks]
fair
fair_pdr
time time_refuse2 time_refuse15: timing

[options]
fair: mode prove
fair: depth 2
fair_pdr: mode prove
timing: mode prove
timing: depth 2
timeout 600

[engines]
fair: smtbmc bitwuzla
fair_pdr: abc pdr
timing: smtbmc bitwuzla

[script]
fair: read_slang -D FORMAL alp_pkg.sv alp_l2_pkg.sv alp_fv_pkg.sv alp_l2_miss.sv alp_l2_miss_props.sv alp_l2_miss_fv.sv --top alp_l2_miss_fv
fair_pdr: read_slang -D FORMAL alp_pkg.sv alp_l2_pkg.sv alp_fv_pkg.sv alp_l2_miss.sv alp_l2_miss_props.sv alp_l2_miss_fv.sv --top alp_l2_miss_fv
time: read_slang -D FORMAL alp_pkg.sv alp_l2_pkg.sv alp_fv_pkg.sv alp_l2_miss.sv alp_l2_miss_props.sv alp_l2_miss_fv.sv --top alp_l2_miss_fv -G CheckTime=1 -G WalkRefusal=0
time_refuse2: read_slang -D FORMAL alp_pkg.sv alp_l2_pkg.sv alp_fv_pkg.sv alp_l2_miss.sv alp_l2_miss_props.sv alp_l2_miss_fv.sv --top alp_l2_miss_fv -G CheckTime=1 -G WalkRefusal=1139
time_refuse15: read_slang -D FORMAL alp_pkg.sv alp_l2_pkg.sv alp_fv_pkg.sv alp_l2_miss.sv alp_l2_miss_props.sv alp_l2_miss_fv.sv --top alp_l2_miss_fv -G CheckTime=1 -G WalkRefusal=1906
prep -top alp_l2_miss_fv
flatten
memory_map
opt -fast
fair_pdr: chformal -remove alp_l2_miss_fv/*helper_*

[files]
../rtl/alp_pkg.sv
../rtl/alp_l2_pkg.sv
../rtl/alp_l2_miss.sv
alp_fv_pkg.sv
alp_l2_miss_props.sv
alp_l2_miss_fv.sv
