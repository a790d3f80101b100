#!/usr/bin/env bash
# verilates one netlist module as a library, with the wrappers of the libraries below it
set -u
name=$1
out=$GATES_BLOCKS/$name
mkdir -p "$GATES_BLOCKS"
exec 9>"$GATES_BLOCKS/$name.lock"
flock 9
[ -f "$out/done" ] && exit 0
rm -rf "$out"
mkdir -p "$out" "$GATES_BLOCKS/wrappers"
(
  ulimit -v $((GATES_MEM_GB * 1048576))
  exec /usr/bin/time -v -o "$out/build.time" nice verilator --cc --build -j "$GATES_JOBS" --output-groups "$GATES_GROUPS" \
    --lib-create "$name" --top-module "$name" $GATES_VFLAGS -Mdir "$out" -MAKEFLAGS "$GATES_OPT" \
    -y "$GATES_BLOCKS/wrappers" -y "$GATES_NETLIST_DIR" "$GATES_NETLIST_DIR/$name.v" $GATES_SOURCES
) >"$out/build.log" 2>&1 || {
  echo "library $name did not build (see $out/build.log)"
  exit 1
}
cp "$out/$name.sv" "$GATES_BLOCKS/wrappers/$name.sv"
awk -F': ' -v name="$name" '/Elapsed/ { t = $2 } /Maximum resident/ { m = $2 }
  END { printf "library %s built in %s, %.2f GB\n", name, t, m / 1048576 }' "$out/build.time" | tee "$out/done"
