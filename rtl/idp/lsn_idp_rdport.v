// ----------------------------------------------------------------------------
// lsn_idp_rdport: pixel-memory read port of one row FSM, shared by its two
//                 fetch lanes (lsn_idp_fetch).
//
// Function: one request register (address, lane, keep flag) held until its
//           grant. A lane's request is taken when the register is empty or
//           granted in the same cycle; when both lanes want, the lane not
//           served last is taken. A grant is marked kept for its lane
//           (fire_kept) unless the lane dropped its answers (restart, flush)
//           while the request waited; the lane's own pipe then drops
//           answers of lanes that restart after the grant.
// Latency:  take in cycle n -> pm_rd_req from cycle n+1 until the grant;
//           answers LAT cycles after the grant (counted for busy).
// Handshake: pm_rd_req/pm_rd_addr from flops, held until pm_rd_gnt.
// ----------------------------------------------------------------------------
module lsn_idp_rdport #(
    parameter integer LA_W = 15,  // line address width
    parameter integer LAT  = 3    // pixel-memory grant to data
) (
    input  wire              clk,
    input  wire              rst_n,
    // lanes (index 0: lane A, 1: lane B)
    input  wire [       1:0] want,        // the lane may issue this cycle
    input  wire [2*LA_W-1:0] rq_line,     // line address per lane
    input  wire [       1:0] drop,        // the lane drops its answers (restart, clr)
    output wire [       1:0] take,        // the lane's request is taken
    output wire [       1:0] pend,        // the waiting request is the lane's
    output wire [       1:0] fire_kept,   // a kept request of the lane is granted
    // pixel-memory read port
    output wire              pm_rd_req,
    input  wire              pm_rd_gnt,
    output wire [  LA_W-1:0] pm_rd_addr,
    // status
    output wire              busy         // request waiting or answer due
);

  generate
    if (LAT < 2 || LAT > 8) begin : g_bad_lat
      $error("lsn_idp_rdport: LAT must be 2..8");
    end
  endgenerate

  reg             req_q;  // request waiting for its grant
  reg             lane_q;  // its lane
  reg             keep_q;  // its answer is kept
  reg             last_q;  // lane served last
  reg  [ LAT-1:0] due_q;  // any answer due
  reg  [LA_W-1:0] addr_q;

  wire            free;
  wire            sel_b;
  wire            issue;
  wire            fire;

  // both lanes want: the one not served last
  assign free  = ~req_q | pm_rd_gnt;
  assign sel_b = want[1] & (~want[0] | ~last_q);
  assign take  = {free & sel_b, free & want[0] & ~sel_b};
  assign issue = |take;
  assign fire  = req_q & pm_rd_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q  <= 1'b0;
      lane_q <= 1'b0;
      keep_q <= 1'b0;
      last_q <= 1'b0;
      due_q  <= {LAT{1'b0}};
    end else begin
      if (issue) begin
        req_q  <= 1'b1;
        lane_q <= sel_b;
        keep_q <= 1'b1;
        last_q <= sel_b;
      end else begin
        if (fire) req_q <= 1'b0;
        if (drop[lane_q]) keep_q <= 1'b0;
      end
      due_q <= {due_q[LAT-2:0], fire};
    end
  end

  always @(posedge clk) begin
    if (issue) addr_q <= sel_b ? rq_line[LA_W+:LA_W] : rq_line[0+:LA_W];
  end

  assign pend       = {req_q & lane_q, req_q & ~lane_q};
  assign fire_kept  = {fire & keep_q & lane_q, fire & keep_q & ~lane_q};
  assign pm_rd_req  = req_q;
  assign pm_rd_addr = addr_q;
  assign busy       = req_q | (|due_q);

endmodule
