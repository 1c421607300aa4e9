#!/bin/bash
# compiler wrapper for test and mutant builds (OBJCACHE in verilated.mk): an object whose
# preprocessed source and flags were compiled before is copied from MUTANT_OBJCACHE instead
set -u
cache=${MUTANT_OBJCACHE:?MUTANT_OBJCACHE is not set}
args=("$@")

# object, source and the same command as a preprocessor run
out=
src=
compile=0
prep=()
for ((i = 0; i < ${#args[@]}; i++)); do
  arg=${args[i]}
  case $arg in
    -o)
      out=${args[i + 1]}
      i=$((i + 1))
      continue
      ;;
    -c) compile=1 ;;
    -MMD | -MP) continue ;;
    *.cpp | *.c) src=$arg ;;
  esac
  [ "$arg" = -c ] && arg=-E
  prep+=("$arg")
done

# a precompiled header is named by its suffixed stem, which exists only as the .gch that the
# preprocessor cannot read, so it reads the header itself
for ((i = 0; i < ${#prep[@]}; i++)); do
  if [ "${prep[i]}" = -include ] && [ ! -f "${prep[i + 1]}" ] && [ -f "${prep[i + 1]%.*}" ]; then
    prep[i + 1]=${prep[i + 1]%.*}
  fi
done

# precompiled headers and links are not cached
if [ $compile -eq 0 ] || [ -z "$src" ]; then
  exec "$@"
fi

# OBJCACHE_SCOPE=global caches only sources outside the build folder, the Verilator runtime,
# because the generated model differs from build to build and its preprocessing costs time
if [ "${OBJCACHE_SCOPE:-all}" = global ] && [[ $src != */* ]]; then
  exec "$@"
fi
[ -n "$out" ] || out=$(basename "${src%.*}").o

# the key covers the flags and the source after preprocessing, so a changed header misses
text=$(mktemp)
if ! "${prep[@]}" > "$text" 2> /dev/null; then
  rm -f "$text"
  exec "$@"
fi
key=$( (printf '%s\n' "${prep[@]}" && cat "$text") | sha256sum | cut -c1-40)
rm -f "$text"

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
