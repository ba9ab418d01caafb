#!/usr/bin/env bash
# print the source files of a Verilator-style .f list, nested lists expanded
expand() {
  while read -r entry rest; do
    case "$entry" in
      ''|'#'*|+incdir*) ;;
      -f) expand < "$rest" ;;
      *) echo "$entry" ;;
    esac
  done
}
expand < "$1"
