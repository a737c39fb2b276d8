# Reads the SF build of one tree and writes every instance of one module as a flat design of its own
yosys -import

set flow $::env(FLOW_HOME)
foreach macro {fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty -lib $flow/platforms/asap7/lib/NLDM/$macro.lib
}

set tree $::env(TREE)
set files {}
set fh [open $tree/rtl/wf_sf.f r]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend files $tree/$line
  }
}
close $fh

read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy --top wf_home {*}$files
hierarchy -top wf_home

# Instances of the module, flattened
set module $::env(MODULE)
set instances [tee -q -s result.string select -list-mod "$module\$*"]
if {[llength $instances] == 0} {
  error "no instance of $module in wf_home"
}
flatten "$module\$*"
delete "$module\$*" %n
delete =A:blackbox
design -save reduced

# One design per instance, each with its own top. The dollar sign goes because the make files of eqy
# would expand it.
set index 0
foreach instance $instances {
  design -load reduced
  delete $instance %n
  regsub -all {[$.\[\]]} [string trimleft $instance \\] _ name
  yosys rename $instance $name
  hierarchy -top $name
  write_rtlil $::env(OUT).$index.il

  # Registers by name, and the ports of a module that has no register, because eqy wants one match
  set matched {}
  set registers 0
  foreach wire [tee -q -s result.string select -list "$name/w:*"] {
    if {[regexp {_q$} $wire]} {
      incr registers
    }
  }
  if {$registers == 0} {
    foreach wire [tee -q -s result.string select -list "$name/i:*" "$name/o:*"] {
      lappend matched [lindex [split $wire /] end]
    }
  }
  set fh [open $::env(OUT).$index.match w]
  puts $fh "gold-match *_q"
  foreach wire [lsort -unique $matched] {
    puts $fh "gold-match $wire"
  }
  close $fh
  incr index
}

set fh [open $::env(OUT).count w]
puts $fh $index
close $fh
