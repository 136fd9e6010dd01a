# Parameters on the black-box units are dropped, because the netlist reader of
# OpenSTA takes no parameter list on an instance. Each unit netlist is built
# with the values of the build.
foreach unit $::env(SYNTH_BLACKBOXES) {
  set cells $::env(DESIGN_NAME)/t:$unit
  set text [tee -q -s result.string dump $cells]
  foreach {match name} [regexp -all -inline {parameter \\(\S+)} $text] {
    setparam -unset $name $cells
  }
}
