yosys -import

set top $::env(ELAB_TOP)
set blackboxes {fakeregfile_64x64 fakeregfile_128x64}

# read with the synthesis view
# --no-proc leaves process lowering to yosys proc, which turns an incomplete always block into a latch
set slang_args [list -D SYNTHESIS --ignore-assertions --no-proc --top $top]
foreach macro $blackboxes {
  lappend slang_args --blackboxed-module $macro
}
read_slang {*}$slang_args {*}$::env(ELAB_SOURCES)

hierarchy -check -top $top
yosys proc
flatten

# latches
log -header "Latch check"
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# loops, undriven and multiply driven nets
log -header "Net check"
check -assert

# inferred memories above the flow limit, which must sit behind the RAM wrapper
log -header "Memory check"
memory_collect
set memory_limit 4096
set oversized {}
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} continue
  set split_at [string first "/" $path]
  set module [string range $path 0 [expr {$split_at - 1}]]
  set cell [string range $path [expr {$split_at + 1}] end]
  set bits [expr {[rtlil::get_param -uint $module $cell WIDTH] * [rtlil::get_param -uint $module $cell SIZE]}]
  if {$bits > $memory_limit} {
    lappend oversized "$path ($bits bits)"
  }
}
if {[llength $oversized] > 0} {
  error "inferred memories over $memory_limit bits: [join $oversized {, }]"
}

log -header "Elaboration of $top is clean"
