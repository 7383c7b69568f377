// pcalc_sync2: two-flop synchronizer for asynchronous inputs, the only place in the block
// where one is sampled. Each bit is synchronized on its own; a multi-bit value is not
// guaranteed to arrive in one clock (the keypad's columns need no such guarantee).
module pcalc_sync2 #(
    parameter int               WIDTH       = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // Neither Yosys nor OpenROAD has a synchronizer attribute (ASYNC_REG and the like are
  // FPGA vendors'). keep holds both stages' nets, and so their flops, through optimization
  // under these names, so the chain stays two flops that timing and CDC reports can find.
  (* keep *)logic [WIDTH-1:0] meta_q;
  (* keep *)logic [WIDTH-1:0] sync_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

endmodule
