// pcalc_formal_wb_props: proof obligations of pcalc_wb_slave, bound into it, and the classic
// Wishbone master they assume, which may end a cycle at any clock by dropping CYC. Each
// property is one expression, checked outside reset, against a model of the transfers
// accepted that follows the bus alone.
module pcalc_formal_wb_props
  import pcalc_pkg::*;
(
    input logic        clk_i,
    input logic        rst_i,
    input logic [11:2] wb_adr_i,
    input logic [ 3:0] wb_sel_i,
    input logic        wb_cyc_i,
    input logic        wb_stb_i,
    input logic        wb_we_i,
    input logic [31:0] wb_dat_i,
    input logic [31:0] wb_dat_o,
    input logic        wb_ack_o,
    input logic        wb_err_o,
    input logic        side_effect,  // any store request, register-file write, command or W1C
    input logic        running,
    input logic        key_discard
);

  localparam int AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_ONE = AGE_W'(1);
  localparam logic [AGE_W-1:0] AGE_TWO = AGE_W'(2);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  // wb_adr_i[11:10] of the program store window.
  localparam logic [1:0] PAGE_PSTORE = 2'b00;
  localparam int WORD_LSB = 2;
  // Commands sit in byte lane 1 of the CSR.
  localparam int LANE_COMMAND = 1;

  // The solver starts every register at any value except this one, so the first clock is
  // in reset and the proof covers every state reachable from reset. The initial value is
  // the formal start state, which a reset cannot give.
  /* verilator lint_off PROCASSINIT */
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic response;
  logic model_accept;
  logic model_cancel;
  logic open_q;  // an accepted transfer has had no response yet
  logic [AGE_W-1:0] age_q;  // clocks since it was accepted
  logic store_read_q;  // it was a program-store read
  logic answered_q;  // the last accepted transfer has had its response
  logic request_waiting_q;  // a strobe was on the bus with no response in the last clock
  logic side_effect_q;
  logic cyc_low_q;  // CYC was low at the last edge
  logic store_read_cancelled_q;  // a program-store read was cancelled at the last edge
  logic [31:0] dat_o_before_q;  // wb_dat_o in the clock before the last edge
  logic [11:2] held_adr_q;
  logic [3:0] held_sel_q;
  logic held_we_q;
  logic [31:0] held_dat_q;
  logic start_accept;  // a START accepted in this clock, from the bus and RUNNING alone

  assign response = wb_ack_o | wb_err_o;
  // A strobe is accepted when none is open and no response is on the bus.
  assign model_accept = wb_cyc_i & wb_stb_i & ~open_q & ~response;
  // CYC low before the response ends the cycle: the open transfer gets no response.
  assign model_cancel = open_q & ~response & ~wb_cyc_i;
  // A CSR write with the START bit in a selected command lane, while halted.
  assign start_accept = model_accept && wb_we_i && wb_adr_i == ADDR_CSR[11:WORD_LSB]
      && wb_sel_i[LANE_COMMAND] && wb_dat_i[CSR_START] && !running;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    if (rst_i) begin
      open_q <= 1'b0;
      age_q <= '0;
      store_read_q <= 1'b0;
      answered_q <= 1'b0;
      request_waiting_q <= 1'b0;
      side_effect_q <= 1'b0;
      cyc_low_q <= 1'b0;
      store_read_cancelled_q <= 1'b0;
    end else begin
      if (model_accept) begin
        open_q <= 1'b1;
        age_q <= AGE_ONE;
        store_read_q <= (wb_adr_i[11:10] == PAGE_PSTORE) && !wb_we_i;
        answered_q <= 1'b0;
      end else begin
        if (response || model_cancel) begin
          open_q <= 1'b0;
          answered_q <= 1'b1;
        end
        if (age_q != AGE_MAX) begin
          age_q <= age_q + AGE_ONE;
        end
      end
      request_waiting_q <= wb_cyc_i && wb_stb_i && !response;
      side_effect_q <= side_effect;
      cyc_low_q <= !wb_cyc_i;
      store_read_cancelled_q <= model_cancel && store_read_q;
    end
    held_adr_q <= wb_adr_i;
    held_sel_q <= wb_sel_i;
    held_we_q <= wb_we_i;
    held_dat_q <= wb_dat_i;
    dat_o_before_q <= wb_dat_o;
  end

  always_comb begin
    if (!past_valid_q) begin
      m_reset_first : assume (rst_i);
    end
    if (!rst_i) begin
      // Classic master: a strobe and its request stay unchanged until the response, unless
      // the master drops CYC, which it may do at any clock; with CYC low the rest is free. The
      // data only matters, and so is only held, for a write.
      m_classic_hold :
      assume (!request_waiting_q || !wb_cyc_i || (wb_stb_i && wb_adr_i == held_adr_q
          && wb_sel_i == held_sel_q && wb_we_i == held_we_q
          && (!wb_we_i || wb_dat_i == held_dat_q)));

      p_ack_err_exclusive : assert (!(wb_ack_o && wb_err_o));
      p_one_response : assert (!(response && answered_q));
      // ACK or ERR one clock after acceptance; an ACK two after, for a program-store read.
      p_response_needs_transfer :
      assert (!response || (open_q && (age_q == AGE_ONE
          || (wb_ack_o && store_read_q && age_q == AGE_TWO))));
      p_response_in_time : assert (!open_q || response || (age_q == AGE_ONE && store_read_q));
      p_err_no_side_effect : assert (!(wb_err_o && side_effect_q));
      // Cycle abort: both outputs are flops, so the rule is on the clock after the CYC-low
      // edge; a cancelled program-store read does not load the read data register.
      p_no_response_after_cyc_low : assert (!(response && cyc_low_q));
      p_cancelled_read_keeps_data :
      assert (!(store_read_cancelled_q && wb_dat_o != dat_o_before_q));
      // The key register drops its unread key in START's accepting clock and in no other.
      p_discard_is_start : assert (key_discard == start_accept);
    end
  end

endmodule
