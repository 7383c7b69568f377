// pcalc_formal_wb_props: proof obligations of pcalc_wb_slave, bound into it, and the classic
// Wishbone master they assume. Each property is one expression, checked outside reset,
// against a model of the transfers accepted that follows the bus alone.
module pcalc_formal_wb_props (
    input logic        clk_i,
    input logic        rst_i,
    input logic [11:2] wb_adr_i,
    input logic [ 3:0] wb_sel_i,
    input logic        wb_cyc_i,
    input logic        wb_stb_i,
    input logic        wb_we_i,
    input logic [31:0] wb_dat_i,
    input logic        wb_ack_o,
    input logic        wb_err_o,
    input logic        side_effect  // any store request, register-file write, command or W1C
);

  localparam int AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_ONE = AGE_W'(1);
  localparam logic [AGE_W-1:0] AGE_TWO = AGE_W'(2);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  // wb_adr_i[11:10] of the program store window.
  localparam logic [1:0] PAGE_PSTORE = 2'b00;

  // The solver starts every register at any value except this one, so the first clock is
  // in reset and the proof covers every state reachable from reset. The initial value is
  // the formal start state, which a reset cannot give.
  /* verilator lint_off PROCASSINIT */
  logic past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic response;
  logic model_accept;
  logic open_q;  // an accepted transfer has had no response yet
  logic [AGE_W-1:0] age_q;  // clocks since it was accepted
  logic store_read_q;  // it was a program-store read
  logic answered_q;  // the last accepted transfer has had its response
  logic request_waiting_q;  // a strobe was on the bus with no response in the last clock
  logic side_effect_q;
  logic [11:2] held_adr_q;
  logic [3:0] held_sel_q;
  logic held_we_q;
  logic [31:0] held_dat_q;

  assign response = wb_ack_o | wb_err_o;
  // A strobe is accepted when none is open and no response is on the bus.
  assign model_accept = wb_cyc_i & wb_stb_i & ~open_q & ~response;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    if (rst_i) begin
      open_q <= 1'b0;
      age_q <= '0;
      store_read_q <= 1'b0;
      answered_q <= 1'b0;
      request_waiting_q <= 1'b0;
      side_effect_q <= 1'b0;
    end else begin
      if (model_accept) begin
        open_q <= 1'b1;
        age_q <= AGE_ONE;
        store_read_q <= (wb_adr_i[11:10] == PAGE_PSTORE) && !wb_we_i;
        answered_q <= 1'b0;
      end else begin
        if (response) begin
          open_q <= 1'b0;
          answered_q <= 1'b1;
        end
        if (age_q != AGE_MAX) begin
          age_q <= age_q + AGE_ONE;
        end
      end
      request_waiting_q <= wb_cyc_i && wb_stb_i && !response;
      side_effect_q <= side_effect;
    end
    held_adr_q <= wb_adr_i;
    held_sel_q <= wb_sel_i;
    held_we_q  <= wb_we_i;
    held_dat_q <= wb_dat_i;
  end

  always_comb begin
    if (!past_valid_q) begin
      m_reset_first : assume (rst_i);
    end
    if (!rst_i) begin
      // Classic master: a strobe and its request stay unchanged until the response; the
      // data only matters, and so is only held, for a write.
      m_classic_hold :
      assume (!request_waiting_q || (wb_cyc_i && wb_stb_i && wb_adr_i == held_adr_q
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
    end
  end

endmodule
