# Unit instances of wf_home as plain black boxes, run in the flow's canonicalize step

# The netlist reader of OpenROAD fails on the parameter list that Yosys writes on a black box
# instance, so we drop every parameter. The unit runs elaborate with the same values, and a
# value that changed a port would still show as a width mismatch when the netlists are joined.
foreach unit $::env(SYNTH_BLACKBOXES) {
  foreach cell [tee -q -s result.string select -list =$::env(DESIGN_NAME)/t:$unit] {
    set text [tee -q -s result.string dump $cell]
    foreach {line name} [regexp -all -inline -line {^\s*parameter \\(\S+) } $text] {
      setparam -unset $name $cell
    }
  }
}
