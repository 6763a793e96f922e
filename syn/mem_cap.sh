#!/bin/bash
# The cap is on resident memory in a memory cgroup, not on address space,
# because a threaded router reserves far more address space than it touches.
set -u
limit_kib=$1
shift
group=/sys/fs/cgroup/memory/ntw_flow_$$
if mkdir "$group" 2>/dev/null \
  && echo $((limit_kib * 1024)) > "$group/memory.limit_in_bytes" \
  && echo $$ > "$group/cgroup.procs"; then
  trap 'echo $$ > /sys/fs/cgroup/memory/cgroup.procs; rmdir "$group"' EXIT
else
  rmdir "$group" 2>/dev/null
  echo "mem_cap: no memory cgroup could be made, so resident memory is not capped" >&2
fi
/usr/bin/time -f "mem_cap: peak resident memory %M KiB, exit %x" env "$@"
