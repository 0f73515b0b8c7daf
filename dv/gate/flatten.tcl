# Standard cells become plain logic from their Liberty functions, merged into
# the units that synthesis kept, so that Verilator can run the netlist. The
# clock gate (a state table, which read_liberty skips) and the SRAM macros stay
# instances and have models of our own.
yosys -import

foreach lib $::env(GATE_LIBS) {
  if { [string match "fake*" [file tail $lib]] } {
    read_liberty -lib $lib
  } else {
    read_liberty -ignore_miss_func $lib
  }
}
read_verilog -sv -lib $::env(GATE_ICG_MODEL)

# Source attributes are dropped first, which halves the memory of the flatten.
read_verilog -defer $::env(GATE_NETLIST)
hierarchy -top $::env(GATE_TOP)
attrmap -remove src -remove hdlname
flatten -noscopeinfo
opt_clean -purge
stat
write_verilog -noattr $::env(GATE_OUT)
