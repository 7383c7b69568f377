// pcalc_regfile_checker: the register file's write ports never collide: a host write only
// while the sequencer is halted and never with a sequencer write, and the two sequencer
// write ports (a double shift) never name the same register.
module pcalc_regfile_checker
  import pcalc_pkg::REG_IDX_W;
(
    input logic                 clk_i,
    input logic                 rst_i,
    input logic                 running,
    input logic                 host_we,
    input logic                 we_a,
    input logic [REG_IDX_W-1:0] wr_idx_a,
    input logic                 we_b,
    input logic [REG_IDX_W-1:0] wr_idx_b
);

  a_host_write_halted :
  assert property (@(posedge clk_i) disable iff (rst_i) host_we |-> !running);

  a_host_write_alone :
  assert property (@(posedge clk_i) disable iff (rst_i) host_we |-> !(we_a || we_b));

  a_write_ports_distinct :
  assert property (@(posedge clk_i) disable iff (rst_i) we_a && we_b |-> wr_idx_a != wr_idx_b);

endmodule
