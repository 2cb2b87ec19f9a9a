# Schematic netlist of a routed design

# Read the layout
foreach lef $::env(SIGNOFF_LEFS) {
  read_lef $lef
}
read_def $::env(SIGNOFF_DEF)

# Write the netlist over the kit's cell netlists
write_cdl -masters $::env(SIGNOFF_MASTERS) $::env(SIGNOFF_CDL)
