#!/bin/bash
# mem_cap.sh LIMIT_KIB COMMAND [VAR=VALUE ...] ...
#
# Runs a flow command under a cap on resident memory, not on address space: a
# threaded router reserves far more address space than it ever touches. The cap
# is a memory cgroup of its own (cgroup v1, as root); where none can be made,
# the command runs uncapped and the line below says so. The peak resident
# memory of the command's largest process is printed when it ends.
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
