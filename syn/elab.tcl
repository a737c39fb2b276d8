# Structural elaboration check of one variant: latches, loops, undriven and multiply driven nets
yosys -import

set flow $::env(FLOW_HOME)
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64} {
  yosys read_liberty -lib $flow/platforms/asap7/lib/NLDM/$macro.lib
}

set files {}
set fh [open $::env(FLIST) r]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend files $line
  }
}
close $fh

yosys read_slang -D SYNTHESIS -G VARIANT=$::env(VARIANT) --top wf_home {*}$files
yosys hierarchy -check -top wf_home
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
