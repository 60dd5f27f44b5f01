#!/usr/bin/env bash
# =============================================================================
# filelist.sh
# Flatten a nested .f file list to absolute paths
# =============================================================================
set -euo pipefail
root="$1"
expand() {
  while read -r line; do
    [[ -z "$line" || "$line" == //* || "$line" == \#* ]] && continue
    if [[ "$line" == "-f "* ]]; then
      expand < "$root/${line#-f }"
    else
      echo "$root/$line"
    fi
  done
}
expand < "$root/$2" | tr '\n' ' '
