`verilator_config

// An assertion's disable iff on the asynchronous reset is counted as a synchronous use of
// the reset net; the flops themselves use it asynchronously only.
lint_off -rule SYNCASYNCNET

// In the macro build a wide table has one entry per word, so the lane select and the upper
// bits of the padded word are unused there.
lint_off -rule UNUSEDSIGNAL -file "*/vg_ram_1r1w.sv" -match "*rd_lane*"
lint_off -rule UNUSEDSIGNAL -file "*/vg_ram_1r1w.sv" -match "*wr_lane*"
lint_off -rule UNUSEDSIGNAL -file "*/vg_ram_1r1w.sv" -match "*sel_word*"
lint_off -rule UNUSEDSIGNAL -file "*/vg_ram_1r1w.sv" -match "*rd_addr_ext*"
lint_off -rule UNUSEDSIGNAL -file "*/vg_ram_1r1w.sv" -match "*wr_addr_ext*"

// Every unit takes the configuration struct; these datapaths have nothing sized by it.
lint_off -rule UNUSEDPARAM -file "*/vg_rpalu.sv" -match "*'CFG'*"
lint_off -rule UNUSEDPARAM -file "*/vg_recip.sv" -match "*'CFG'*"

// Package constants serve other builds, the proof configuration and the testbench.
lint_off -rule UNUSEDPARAM -file "*/vg_pkg.sv"

// The register block takes initialization status from the sweep pointer; the context
// store's done flag is kept on its port for unit tests.
lint_off -rule UNUSEDSIGNAL -file "*/vg_top.sv" -match "*ctx_init_done*"
