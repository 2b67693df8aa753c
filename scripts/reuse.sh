# Timestamps of a reused testbench build

# Give every generated file of the folder $1 that equals its copy in the
# earlier build $2 the timestamp of that copy, so make recompiles only the
# files that changed. A makefile names the include folders by their full
# path, so one from another checkout, whose root is ALY_REUSE_ROOT, is
# compared with that root replaced by this checkout's root $3. Sets
# header_changed to 1 if a generated header differs.
keep_timestamps() {
  header_changed=0
  for file in "$1"/*.cpp "$1"/*.h "$1"/*.mk; do
    previous=$2/$(basename "$file")
    if cmp -s "$file" "$previous"; then
      touch -r "$previous" "$file"
    elif [ -n "${ALY_REUSE_ROOT:-}" ] && [ "${file%.mk}" != "$file" ] && [ -f "$previous" ] &&
      sed "s|$ALY_REUSE_ROOT/|$3/|g" "$previous" | cmp -s "$file" -; then
      touch -r "$previous" "$file"
    elif [ "${file%.h}" != "$file" ]; then
      header_changed=1
    fi
  done
}
