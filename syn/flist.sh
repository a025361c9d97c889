#!/bin/sh
# ============================================================================
# flist.sh : flatten a Verilog file list for the flow
# ============================================================================
# Usage: flist.sh ROOT LIST files|incdirs|defines
# Relative paths are taken from ROOT, as the file lists are written from the
# repository root. Nested -f lists are expanded in place.
set -eu

root=$1
list=$2
mode=$3

path_of() {
  case $1 in
    /*) printf '%s\n' "$1" ;;
    *)  printf '%s/%s\n' "$root" "$1" ;;
  esac
}

expand() {
  if [ ! -f "$1" ]; then
    echo "flist.sh: cannot read $1" >&2
    exit 1
  fi
  sed -e 's#//.*$##' -e 's/#.*$//' "$1" | tr -s ' \t' '\n\n' | while read -r word; do
    case $word in
      '')
        ;;
      +incdir+*)
        if [ "$mode" = incdirs ]; then path_of "${word#+incdir+}"; fi
        ;;
      +define+*)
        if [ "$mode" = defines ]; then printf '%s\n' "-D${word#+define+}"; fi
        ;;
      -f | -F)
        read -r nested
        expand "$(path_of "$nested")"
        ;;
      [-+]*)
        ;;
      *)
        if [ "$mode" = files ]; then path_of "$word"; fi
        ;;
    esac
  done
}

expand "$(path_of "$list")" | awk '!seen[$0]++' | tr '\n' ' '
