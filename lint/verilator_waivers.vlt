`verilator_config
// Shared include: every module that includes lsn_defs.vh gets all of its
// localparams and uses a few; the unused ones are by design of that file.
// (-match is needed: a -file/-lines waiver covers only the first inclusion.)
lint_off -rule UNUSEDPARAM -file "*/lsn_defs.vh" -match "*"
// The same for the partition-boundary constants (lsn_bnd_defs.vh).
lint_off -rule UNUSEDPARAM -file "*/lsn_bnd_defs.vh" -match "*"
// The clock gate's behavioural model is a latch on purpose (transparent
// while clk is low); ASAP7 builds use the platform's clock-gate cell.
lint_off -rule LATCH -file "*/lsn_clk_gate.v" -lines 29
// Simulation model of the platform clock gate: a latch on purpose.
lint_off -rule LATCH -file "*/ICGx2_ASAP7_75t_R.v" -lines 18
