# Liberty views of the ASAP7 memory macros, which the checks read as black
# boxes. macro_libs NAME prints their paths, or names the missing one under
# NAME and fails.
macro_libs() {
  local platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
  local lib
  for lib in "$platform"/lib/NLDM/fakeram7_*.lib "$platform"/lib/NLDM/fakeregfile_*.lib; do
    if [ ! -f "$lib" ]; then
      echo "$1: missing macro library $lib" >&2
      return 1
    fi
    echo "$lib"
  done
}
