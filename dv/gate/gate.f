// Gate-level runs of the top at the layout size, paths from this folder (-F); the netlist
// and the cell models are added by make
+define+VG_ASAP7
+define+VG_LAYOUT
+incdir+../../rtl
+incdir+../tb
../../rtl/vg_pkg.sv
../../rtl/macro/fakeregfile_128x64.sv
vg_top_gate.sv
