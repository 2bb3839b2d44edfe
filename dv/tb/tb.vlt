`verilator_config

// The bench models keep their state in variables that the clocked process
// updates with blocking assignments, as behavioural models do.
lint_off -rule BLKSEQ -file "*dv/tb/*"

// Bench arithmetic mixes 32- and 64-bit integers, and structures decode only
// the fields a check looks at, so zero extension and unused bits are intended.
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNUSEDPARAM -file "*dv/tb/*"

// Classes live in the files of the module or package that uses them, and the
// stand-in of the engine carries the engine's module name on purpose.
lint_off -rule DECLFILENAME -file "*dv/tb/*"

// The bench sets the memory's ring windows by hierarchical reference, which
// lint does not count as a driver.
lint_off -rule UNDRIVEN -file "*dv/tb/sm_axi_mem.sv"

// The self-test master keeps addresses and word indices in 64-bit integers
// and narrows them to the bus and the image, whose ranges they never exceed.
lint_off -rule WIDTHTRUNC -file "*dv/tb/selftest/tb_selftest.sv"

// The AXI4-Lite master raises VALID from the calling task, so a transfer can
// go out in the first cycle out of reset, and its clocked process lowers it.
lint_off -rule MULTIDRIVEN -file "*dv/tb/selftest/tb_selftest.sv" -match "*s_axil_*valid*"
