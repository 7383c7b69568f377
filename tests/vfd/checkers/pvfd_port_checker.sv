// pvfd_port_checker: the tube-safety rules of pundit_vfd at its output ports: at most one
// grid, no anode without a grid, anodes stable while a grid is on, grids switch only through
// a dark clock, filament legs never high together and never one straight after the other,
// and every output off after a reset edge.
module pvfd_port_checker #(
    parameter int GRIDS = pvfd_pkg::GRIDS_DEFAULT
) (
    input logic                         clk_i,
    input logic                         rst_i,
    input logic [            GRIDS-1:0] grid_o,
    input logic [pvfd_pkg::ANODE_W-1:0] anode_o,
    input logic                         fil_a_o,
    input logic                         fil_b_o,
    input logic                         irq_o
);

  logic [            GRIDS-1:0] grid_q;
  logic [pvfd_pkg::ANODE_W-1:0] anode_q;
  logic                         fil_a_q;
  logic                         fil_b_q;
  logic                         rst_q;

  // Copies of the clock before; the assertions wait one clock after reset for them.
  always_ff @(posedge clk_i) begin
    grid_q  <= grid_o;
    anode_q <= anode_o;
    fil_a_q <= fil_a_o;
    fil_b_q <= fil_b_o;
    rst_q   <= rst_i;
  end

  a_grid_one_hot_or_off :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(grid_o));

  a_no_anode_without_grid :
  assert property (@(posedge clk_i) disable iff (rst_i) grid_o == '0 |-> anode_o == '0);

  a_anodes_stable_while_grid_on :
  assert property (@(posedge clk_i) disable iff (rst_i || rst_q)
      grid_o != '0 && grid_o == grid_q |-> anode_o == anode_q)
  else $error("anode_o changed while a grid was on (ghosting)");

  a_grid_switch_through_dark :
  assert property (@(posedge clk_i) disable iff (rst_i || rst_q)
      grid_o != '0 && grid_q != '0 |-> grid_o == grid_q)
  else $error("one grid followed another with no dark clock between");

  a_filament_legs_exclusive :
  assert property (@(posedge clk_i) disable iff (rst_i) !(fil_a_o && fil_b_o))
  else $error("fil_a_o and fil_b_o high together");

  // The dead time is at least one clock: a leg never rises the clock after the other was high.
  a_filament_dead_time :
  assert property (@(posedge clk_i) disable iff (rst_i || rst_q)
      !(fil_a_o && fil_b_q) && !(fil_b_o && fil_a_q));

  a_reset_outputs_off :
  assert property (@(posedge clk_i)
      rst_i |=> grid_o == '0 && anode_o == '0 && !fil_a_o && !fil_b_o && !irq_o);

endmodule
