#!/usr/bin/env bash
set -u

# COMPILER COMMAND
src=
obj=
prev=
for arg in "$@"; do
  [ "$prev" = -o ] && obj=$arg
  case $arg in
    *.cpp) src=$arg ;;
  esac
  prev=$arg
done

# Verilator's run-time library only, every other file compiles as usual
case $src in
  */include/verilated*.cpp) ;;
  *) exec "$@" ;;
esac
[ -n "${VLIB_CACHE:-}" ] && [ -n "$obj" ] && [ -f "$src" ] || exec "$@"

# The key covers the command without the object name, the compiler version,
# the source and the headers beside it, so that other flags, defines, compiler
# or Verilator install never reuse an object.
key=$({
  for arg in "$@"; do [ "$arg" = "$obj" ] || printf '%s\n' "$arg"; done
  "$1" --version
  cat "$src" "$(dirname "$src")"/*.h
} | sha1sum | cut -c1-40)
cached=$VLIB_CACHE/$key.o

# LOOKUP
if [ -f "$cached" ] && cp "$cached" "$obj"; then
  exit 0
fi

# COMPILE AND STORE
# The object is renamed into place, so that a parallel build never copies a
# part of it.
"$@" || exit
mkdir -p "$VLIB_CACHE"
cp "$obj" "$cached.$$" && mv -f "$cached.$$" "$cached"
exit 0
