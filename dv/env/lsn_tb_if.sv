// ----------------------------------------------------------------------------
// lsn_tb_if: side-band signals of the top-level bench: both clocks, the two
// resets (driven by the environment), the interrupt, the fault outputs and
// the Q-channel (qreq_n driven by the tests, high unless a test lowers it).
// clk_core is the core clock that lsn_npu sees: tb_top's clock gate, whose
// enable clk_core_en is high unless a Q-channel stop test's clock-controller
// model lowers it. While such a test has the clock stopped, nothing waits on
// clk_core (the environment's waits are on clk_bus; its reset task alone
// waits on clk_core, and it runs with the clock on).
// ----------------------------------------------------------------------------
interface lsn_tb_if (
    input logic clk_bus,
    input logic clk_core
);
  // high at time 0 so that the environment's first drive low is a falling
  // edge at the block's reset pins; a reset synchronizer whose output starts
  // at zero under random initial state gives its flops no falling edge, so
  // they take their reset at the first clock edge (lsn_ram_1r1w_chk skips it)
  logic rst_bus_n = 1'b1;
  logic rst_core_n = 1'b1;
  logic irq;
  logic fault_ce;
  logic fault_ue;
  logic [23:0] err_ev;  // the safety unit's err_ev input (tb_top, LSN_ES_NUM bits), error tests
  logic qreq_n = 1'b1;
  logic clk_core_en = 1'b1;  // tb_top's core clock gate enable (Q-channel clock controller)
  logic qaccept_n;
  logic qdeny;
  logic qactive;
endinterface
