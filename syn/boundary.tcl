# Unit boundary queries for syn/boundary.sh and syn/joint.sh, run as yosys -c
# with the BOUNDARY_* settings in the environment
set unit $::env(BOUNDARY_UNIT)
set out $::env(BOUNDARY_OUT)

foreach lib $::env(BOUNDARY_LIBS) {
  yosys read_liberty -lib $lib
}

# Top level: the units as empty boxes and the logic between them
if {$::env(BOUNDARY_MODE) eq "top"} {
  yosys read_slang -D SYNTHESIS --keep-hierarchy {*}$::env(BOUNDARY_OPTIONS) --top $unit \
    {*}$::env(BOUNDARY_FILES)
  yosys hierarchy -check -top $unit
  yosys blackbox * $unit %d
  yosys proc
  yosys opt_clean
  yosys write_json $out/top.json
  exit 0
}

# One unit: input ports in the combinational cone of every output port,
# cut at flops and macros
yosys read_slang -D SYNTHESIS {*}$::env(BOUNDARY_OPTIONS) --top $unit {*}$::env(BOUNDARY_FILES)
yosys hierarchy -check -top $unit
yosys proc
yosys flatten
yosys opt_clean

# The traversal stops at flops, macros and memory writes. An asynchronous
# read of a flop array is crossed from address to data, which is what the
# read multiplexer does. memory_map would do the same but takes minutes.
set state {$dff $dffe $adff $adffe $aldff $aldffe $sdff $sdffe $sdffce $dffsr $dffsre $ff
  $dlatch $adlatch $dlatchsr $sr $memwr_v2 $meminit_v2}
foreach lib $::env(BOUNDARY_LIBS) {
  lappend state [file rootname [file tail $lib]]
}
yosys select -assert-none t:* t:\$* %d t:fakeram* %d t:fakeregfile* %d
set stop ":-[join $state ,]"
yosys insbuf

# Outputs reached from some input first, then each of those traced back
yosys tee -q -o $out/reached.txt select -list i:* %co*$stop o:* %i

set reached [open $out/reached.txt]
set result [open $out/paths.txt w]
foreach line [split [read $reached] "\n"] {
  if {$line eq ""} {
    continue
  }
  if {![regexp "^$unit/(\[A-Za-z_\]\[A-Za-z0-9_\]*)\$" $line -> port]} {
    puts $result "unparsed\t$line"
    continue
  }
  yosys tee -q -o $out/cone.txt select -list w:$port %ci*$stop i:* %i
  set cone [open $out/cone.txt]
  foreach source [split [read $cone] "\n"] {
    if {$source eq ""} {
      continue
    }
    if {[regexp "^$unit/(\[A-Za-z_\]\[A-Za-z0-9_\]*)\$" $source -> input]} {
      puts $result "$unit\t$input\t$port"
    } else {
      puts $result "unparsed\t$source"
    }
  }
  close $cone
}
close $reached
close $result
