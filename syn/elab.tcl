# Elaboration checks

# Collect sources
set root [file dirname [file dirname [file normalize [info script]]]]
set rtl [expr {[info exists ::env(BX_RTL)] ? $::env(BX_RTL) : "$root/rtl"}]
set packages [lsort -unique [glob $rtl/bx_pkg.sv {*}[glob -nocomplain $rtl/*_pkg.sv]]]
set sources [lsort [split [exec find $rtl -name *.sv ! -name *_pkg.sv] "\n"]]
set top [expr {[file exists $rtl/bx_top.sv] ? "--top bx_top" : ""}]
puts "elab: reading [llength $sources] files, top [expr {$top eq "" ? "every unit" : "bx_top"}]"

# Elaborate
yosys read_slang {*}$packages {*}$sources {*}$top
yosys hierarchy -check
yosys proc

# Fail on latches, loops, undriven and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
puts "elab: no latch, loop, undriven or multiply driven net"
