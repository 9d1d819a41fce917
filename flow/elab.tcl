set slang_args [list --top $::env(ELAB_TOP) --keep-hierarchy --ignore-assertions --unroll-limit 100000]
foreach module $::env(ELAB_BLACKBOXES) {
  lappend slang_args --blackboxed-module $module
}
yosys read_slang {*}$slang_args {*}$::env(ELAB_FILES)

yosys hierarchy -check -top $::env(ELAB_TOP)
yosys proc

# latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_SR_*

# The frontend ties a variable that nothing drives to x, which check does not report,
# so such ties are searched for in the netlist before any optimization.
set netlist [file join $::env(ELAB_DIR) after_proc.il]
yosys write_rtlil $netlist
set undriven {}
set module ""
set in_buffer 0
set source [open $netlist]
while {[gets $source line] >= 0} {
  if {[regexp {^module (\S+)} $line -> module]} {
    continue
  }
  if {[regexp {^  cell \$buf } $line]} {
    set in_buffer 1
    set input ""
    set output ""
    continue
  }
  if {$in_buffer} {
    regexp {^    connect \\A (.*)$} $line -> input
    regexp {^    connect \\Y (.*)$} $line -> output
    if {$line eq "  end"} {
      set in_buffer 0
      if {[regexp {\d+'[01]*x} $input]} {
        lappend undriven "$module $output"
      }
    }
    continue
  }
  if {[regexp {^  connect (\S+(?: \[[^\]]*\])?) (.*)$} $line -> wire value] &&
      [regexp {\d+'[01]*x} $value]} {
    lappend undriven "$module $wire"
  }
}
close $source
foreach net $undriven {
  puts "undriven: $net"
}
if {[llength $undriven] > 0} {
  error "[llength $undriven] undriven nets"
}

# loops and drivers, across unit boundaries
yosys flatten
yosys opt_clean
yosys check -assert
