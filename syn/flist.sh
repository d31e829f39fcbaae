#!/bin/sh
# prints the source files of a .f list, following nested -f lists
expand() {
  while read -r entry rest; do
    case "$entry" in
      "" | "//"*) ;;
      -f) expand < "$rest" ;;
      +define+*) ;;
      *) echo "$entry" ;;
    esac
  done
}
expand < "$1"
