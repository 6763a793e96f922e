#!/usr/bin/env bash
# coverage builds: the make rules call this in place of verilator, which adds the coverage
# options and the cover checkers named in NTW_COVER_SOURCES after the build's own sources
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
# shellcheck disable=SC2086
exec "${NTW_VERILATOR:-verilator}" --coverage-line --coverage-user "$here/cover.vlt" "$@" \
  ${NTW_COVER_SOURCES:-}
