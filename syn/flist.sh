#!/usr/bin/env bash
# Prints the source files named by the given .f file lists (paths relative to the repository
# root, "-f" nesting, "//" comments), one absolute path a line, in list order, each file once.
# Used by syn/config/common.mk to give the layout flow a flat VERILOG_FILES list. An include
# folder (+incdir+, for Verilator) is left out: slang finds an include beside the file that
# includes it.
# Fails when a list or a file it names does not exist.
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
declare -A seen=()
expand() {
  local list="$1" first rest
  [ -f "$root/$list" ] || { echo "flist.sh: missing file list $list" >&2; exit 1; }
  while read -r first rest; do
    case "$first" in
      "" | //* | +incdir+*) ;;
      -f) expand "$rest" ;;
      *)
        [ -f "$root/$first" ] || { echo "flist.sh: $list names missing $first" >&2; exit 1; }
        if [ -z "${seen[$first]:-}" ]; then
          seen[$first]=1
          echo "$root/$first"
        fi
        ;;
    esac
  done < <(sed -e 's://.*$::' "$root/$list")
}
[ $# -gt 0 ] || { echo "usage: flist.sh LIST.f..." >&2; exit 1; }
for list in "$@"; do
  expand "$list"
done
