#!/usr/bin/env bash
# =============================================================================
# flatten_filelist.sh : Expand nested .f file lists into file paths
# =============================================================================
set -euo pipefail
expand() {
  while read -r entry rest; do
    case "$entry" in
      ""|"//"*|"#"*) ;;
      -f) expand < "$rest" ;;
      *) echo "$entry" ;;
    esac
  done
}
cd "$(dirname "$0")/.."
expand < "$1"
