// pcalc_exec_shadow: shadow register file of the execute-stage and register-file checks, written
// only from the committed write ports and accepted host writes, and its comparisons against the
// D operands, the BCD checks and every read port. Shared by the formal proof and the checker.
module pcalc_exec_shadow
  import pcalc_pkg::*;
#(
    parameter int DIGITS = DIGITS_DEFAULT
) (
    input logic clk_i,
    input logic rst_i,
    input logic [REG_IDX_W-1:0] d_rd,
    input logic [REG_IDX_W-1:0] d_rs,
    input logic d_rd_bad,
    input logic d_rs_bad,
    input logic [DIGIT_W-1:0] d_rs_digit0,
    input logic [DIGIT_W-1:0] d_rs_digit1,
    input logic [DIGIT_W*DIGITS-1:0] rd_seen,  // rd as D passes it to the X stage
    input logic [DIGIT_W*DIGITS-1:0] rs_seen,  // rs likewise
    input logic [REG_IDX_W-1:0] rd_idx_a,
    input logic [DIGIT_W*DIGITS-1:0] rd_data_a,
    input logic [REG_IDX_W-1:0] rd_idx_b,
    input logic [DIGIT_W*DIGITS-1:0] rd_data_b,
    input logic we_a,
    input logic [REG_IDX_W-1:0] wr_idx_a,
    input logic [DIGIT_W*DIGITS-1:0] wr_data_a,
    input logic we_b,
    input logic [REG_IDX_W-1:0] wr_idx_b,
    input logic [DIGIT_W*DIGITS-1:0] wr_data_b,
    input logic [REG_IDX_W-1:0] host_reg_idx,
    input logic host_half,
    input logic host_we,
    input logic [3:0] host_byte_en,
    input logic [HOST_W-1:0] host_wdata,
    input logic [HOST_W-1:0] host_rdata,
    output logic rd_mismatch,
    output logic rs_mismatch,
    output logic rs_digits_mismatch,
    output logic rd_check_wrong,
    output logic rs_check_wrong,
    output logic reads_mismatch
);

  localparam int WORD_W = DIGIT_W * DIGITS;
  localparam int WIDE_W = DIGIT_W * DIGITS_MAX;
  // Digits in one host word, and in one byte lane of it.
  localparam int HALF_DIGITS = HOST_W / DIGIT_W;
  localparam int LANE_DIGITS = 2;
  localparam logic [DIGIT_W-1:0] DIGIT_MAX_BCD = 4'd9;

  // Shadow register file. Storage is not reset, so a digit is unknown until a write names
  // it; only known digits are compared, and reset forgets them all.
  logic [NUM_REGS-1:0][WORD_W-1:0] arch_q;
  logic [NUM_REGS-1:0][DIGITS-1:0] known_q;
  logic [NUM_REGS-1:0][WORD_W-1:0] arch_next;  // after this clock's committed writes
  logic [NUM_REGS-1:0][DIGITS-1:0] known_next;
  logic [DIGITS-1:0] host_digit_write;

  // Host write as the address map defines it: half 0 holds digits 7..0, half 1 digits
  // 15..8, byte lane n digits 2n+1..2n; digits at or above DIGITS have no storage.
  always_comb begin
    for (int digit = 0; digit < DIGITS; digit++) begin
      host_digit_write[digit] = host_we && (host_half == (digit >= HALF_DIGITS))
          && host_byte_en[(digit % HALF_DIGITS) / LANE_DIGITS];
    end
  end

  // The sequencer never writes one register on both ports nor while the host writes (the
  // proof assumes both, the checker asserts them), so the order of the updates does not
  // matter.
  always_comb begin
    arch_next  = arch_q;
    known_next = known_q;
    for (int digit = 0; digit < DIGITS; digit++) begin
      if (host_digit_write[digit]) begin
        arch_next[host_reg_idx][DIGIT_W*digit+:DIGIT_W] =
            host_wdata[DIGIT_W*(digit%HALF_DIGITS)+:DIGIT_W];
        known_next[host_reg_idx][digit] = 1'b1;
      end
    end
    if (we_a) begin
      arch_next[wr_idx_a]  = wr_data_a;
      known_next[wr_idx_a] = '1;
    end
    if (we_b) begin
      arch_next[wr_idx_b]  = wr_data_b;
      known_next[wr_idx_b] = '1;
    end
  end

  always_ff @(posedge clk_i) begin
    arch_q <= arch_next;
    if (rst_i) begin
      known_q <= '0;
    end else begin
      known_q <= known_next;
    end
  end

  function automatic logic [WORD_W-1:0] known_bits(input logic [DIGITS-1:0] known);
    logic [WORD_W-1:0] bits;
    for (int digit = 0; digit < DIGITS; digit++) begin
      bits[DIGIT_W*digit+:DIGIT_W] = {DIGIT_W{known[digit]}};
    end
    return bits;
  endfunction

  function automatic logic known_not_bcd(input logic [WORD_W-1:0] word,
                                         input logic [DIGITS-1:0] known);
    logic bad;
    bad = 1'b0;
    for (int digit = 0; digit < DIGITS; digit++) begin
      bad = bad || (known[digit] && (word[DIGIT_W*digit+:DIGIT_W] > DIGIT_MAX_BCD));
    end
    return bad;
  endfunction

  // D stage: operands against the state after the instruction in X commits.
  logic rd_written;  // X writes rd in this clock, so D sees the forwarded value
  logic rs_written;
  logic [WORD_W-1:0] rs_known_bits;

  assign rd_written = (we_a && wr_idx_a == d_rd) || (we_b && wr_idx_b == d_rd);
  assign rs_written = (we_a && wr_idx_a == d_rs) || (we_b && wr_idx_b == d_rs);
  assign rd_mismatch = |((rd_seen ^ arch_next[d_rd]) & known_bits(known_next[d_rd]));
  assign rs_known_bits = known_bits(known_next[d_rs]);
  assign rs_mismatch = |((rs_seen ^ arch_next[d_rs]) & rs_known_bits);
  assign rs_digits_mismatch = |(({d_rs_digit1, d_rs_digit0} ^ arch_next[d_rs][2*DIGIT_W-1:0])
      & rs_known_bits[2*DIGIT_W-1:0]);
  // Only a value read from the register file is checked: a forwarded one never flags, a
  // known digit over 9 always does, and a fully known BCD word never does.
  assign rd_check_wrong = rd_written ? d_rd_bad : (known_not_bcd(
      arch_q[d_rd], known_q[d_rd]
  ) ? !d_rd_bad : (&known_q[d_rd] && d_rd_bad));
  assign rs_check_wrong = rs_written ? d_rs_bad : (known_not_bcd(
      arch_q[d_rs], known_q[d_rs]
  ) ? !d_rs_bad : (&known_q[d_rs] && d_rs_bad));

  // Every read port against the shadow; the host port reads digits at or above DIGITS as 0.
  logic [WIDE_W-1:0] host_arch_wide;
  logic [WIDE_W-1:0] host_known_wide;
  logic [HOST_W-1:0] host_expected;
  logic [HOST_W-1:0] host_compared;

  always_comb begin
    host_arch_wide = '0;
    host_arch_wide[WORD_W-1:0] = arch_q[host_reg_idx];
    host_known_wide = '1;
    host_known_wide[WORD_W-1:0] = known_bits(known_q[host_reg_idx]);
  end

  assign host_expected = host_half ? host_arch_wide[2*HOST_W-1:HOST_W] : host_arch_wide[HOST_W-1:0];
  assign host_compared = host_half ? host_known_wide[2*HOST_W-1:HOST_W]
                                   : host_known_wide[HOST_W-1:0];
  assign reads_mismatch = |((rd_data_a ^ arch_q[rd_idx_a]) & known_bits(
      known_q[rd_idx_a]
  )) || |((rd_data_b ^ arch_q[rd_idx_b]) & known_bits(
      known_q[rd_idx_b]
  )) || |((host_rdata ^ host_expected) & host_compared);

endmodule
