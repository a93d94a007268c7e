# Structural checks on the elaborated design, after read_slang

hierarchy -check -top csd_top
proc
flatten
opt_clean

# Latches
# The design has no clock-gate wrapper, so every latch that proc infers is an
# incomplete combinational assignment.
tee -o build/elab/latches.txt select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Loops and conflicting drivers
tee -o build/elab/check.txt check -assert

# Undriven and multiply driven nets
# check only reports undriven wires that feed a cell, so the flattened netlist
# is written out and syn/csd_drivers.py counts the drivers of every bit.
write_json build/elab/design.json
