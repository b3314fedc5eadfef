# Inputs and Yosys reads shared by the unit-boundary check and the joint
# timing. Each message starts with the caller's prefix.
source "$(dirname "${BASH_SOURCE[0]}")/macro_libs.sh"

# boundary_inputs PREFIX NAME FILE_LIST TABLE checks the tools and files and
# exports the macro libraries and the sources for boundary.tcl
boundary_inputs() {
  local prefix=$1 name=$2 list=$3 table=$4 tool file libs
  for tool in yosys python3; do
    if ! command -v "$tool" >/dev/null; then
      echo "$prefix $tool not found on PATH"
      return 1
    fi
  done
  for file in "$list" "$table"; do
    if [ ! -f "$file" ]; then
      echo "$prefix missing $file"
      return 1
    fi
  done
  libs=$(macro_libs "$name") || return 1
  export BOUNDARY_LIBS=$(echo $libs)
  export BOUNDARY_FILES=$(grep -v '^\s*$' "$list" | tr '\n' ' ')
}

# boundary_query PREFIX MODE UNIT DIR OPTIONS reads UNIT with boundary.tcl
# into a fresh DIR
boundary_query() {
  local prefix=$1 mode=$2 unit=$3 dir=$4 options=$5
  rm -rf "$dir"
  mkdir -p "$dir"
  BOUNDARY_MODE=$mode BOUNDARY_UNIT=$unit BOUNDARY_OUT=$dir BOUNDARY_OPTIONS=$options \
    yosys -q -l "$dir/yosys.log" -c "$(dirname "${BASH_SOURCE[0]}")/boundary.tcl" \
    >"$dir/stdout.log" 2>&1
  if [ $? -ne 0 ]; then
    echo "$prefix cannot read $unit, see $dir/yosys.log"
    grep -iE 'error' "$dir/yosys.log" | head -n 10
    return 1
  fi
}
