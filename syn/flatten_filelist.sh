#!/usr/bin/env bash
# =============================================================================
# flatten_filelist.sh : Expand nested .f file lists into file paths
# =============================================================================
# Entries are relative to the repository root. A missing list or source stops
# the build, because a silently shorter file list would still synthesize.
set -euo pipefail

expand() {
  local list="$1"
  [[ -f "$list" ]] || { echo "flatten_filelist: missing list $list" >&2; exit 1; }
  while read -r entry rest; do
    case "$entry" in
      "" | "//"* | "#"*) ;;
      -f) expand "$rest" ;;
      +* | -*) echo "flatten_filelist: unsupported option $entry in $list" >&2; exit 1 ;;
      *)
        [[ -f "$entry" ]] || { echo "flatten_filelist: missing source $entry in $list" >&2; exit 1; }
        realpath "$entry"
        ;;
    esac
  done < "$list"
}

cd "$(dirname "$0")/.."
for arg in "$@"; do
  case "$arg" in
    *.f) expand "$arg" ;;
    *)
      [[ -f "$arg" ]] || { echo "flatten_filelist: missing source $arg" >&2; exit 1; }
      realpath "$arg"
      ;;
  esac
done
