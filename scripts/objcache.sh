#!/bin/bash
# compiler wrapper for test and mutant builds (OBJCACHE in verilated.mk): an object whose
# source, headers and flags were compiled before is copied from MUTANT_OBJCACHE instead
set -u
cache=${MUTANT_OBJCACHE:?MUTANT_OBJCACHE is not set}
args=("$@")

# object, source and include folders
out=
src=
compile=0
dirs=(.)
for ((i = 0; i < ${#args[@]}; i++)); do
  arg=${args[i]}
  case $arg in
    -o)
      out=${args[i + 1]}
      i=$((i + 1))
      ;;
    -c) compile=1 ;;
    -I*) dirs+=("${arg#-I}") ;;
    *.cpp | *.c) src=$arg ;;
  esac
done

# precompiled headers and links are not cached
if [ $compile -eq 0 ] || [ -z "$src" ]; then
  exec "$@"
fi

# OBJCACHE_SCOPE=global caches only sources outside the build folder, the Verilator runtime,
# because the generated model differs from build to build
if [ "${OBJCACHE_SCOPE:-all}" = global ] && [[ $src != */* ]]; then
  exec "$@"
fi
[ -n "$out" ] || out=$(basename "${src%.*}").o

# The key covers the compiler, the flags, the source and every header in the build folder and
# the include folders. A preprocessor run per object would cost more than most compiles that it
# saves, and every generated source includes all generated headers through the precompiled one.
key=$(
  {
    "${args[0]}" --version
    printf '%s\n' "${args[@]}"
    cat "$src"
    find "${dirs[@]}" -maxdepth 2 -type f \( -name '*.h' -o -name '*.hpp' -o -name '*.vh' \) -print0 2> /dev/null |
      sort -z | xargs -0 -r sha256sum
  } | sha256sum | cut -c1-40
)

if [ -f "$cache/$key.o" ]; then
  cp "$cache/$key.o" "$out"
  [ ! -f "$cache/$key.d" ] || cp "$cache/$key.d" "${out%.o}.d"
  exit 0
fi

"$@" || exit $?
mkdir -p "$cache"
# parallel builds fill the cache, so every file is moved into place whole
[ ! -f "${out%.o}.d" ] || { cp "${out%.o}.d" "$cache/$key.d.$$" && mv "$cache/$key.d.$$" "$cache/$key.d"; }
cp "$out" "$cache/$key.o.$$" && mv "$cache/$key.o.$$" "$cache/$key.o"
