# Job slots shared with a parallel make

# Under a parallel make every job needs a slot, the runner's own make slot or a token from
# make's job server, so that the runner keeps to the job count of the whole make. Outside
# one, slot_take and slot_give do nothing.
slot_fifo=$(printf '%s\n' "${MAKEFLAGS:-}" | sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p')
[ -p "$slot_fifo" ] || slot_fifo=""
export slot_fifo

# Free the own slot that a stopped run may have left taken
slot_reset() {
  rmdir "$1/own_slot" 2>/dev/null || true
}

# Take the make job's own slot if it is free, else wait for a token
slot_take() {
  slot_token=""
  [ -n "$slot_fifo" ] || return 0
  if mkdir "$1/own_slot" 2>/dev/null; then
    slot_token=own
  else
    exec {slot_fd}<>"$slot_fifo"
    IFS= read -r -N 1 -u "$slot_fd" slot_token
  fi
}

slot_give() {
  [ -n "$slot_fifo" ] || return 0
  if [ "$slot_token" = own ]; then
    rmdir "$1/own_slot"
  else
    printf '%s' "$slot_token" >&"$slot_fd"
    exec {slot_fd}>&-
  fi
}
export -f slot_take slot_give
