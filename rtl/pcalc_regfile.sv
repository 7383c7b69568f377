// pcalc_regfile: eight DIGITS-digit BCD registers in flops, two combinational read ports and
// two write ports for the sequencer, and a half-word host port. Data is not reset.
module pcalc_regfile
  import pcalc_pkg::*;
#(
    parameter int DIGITS = DIGITS_DEFAULT
) (
    input logic clk_i,
    pcalc_rf_if.regfile rf,
    pcalc_rf_host_if.regfile host
);

  localparam int WORD_W = DIGIT_W * DIGITS;
  // Digits carried by one host word, and by one byte lane of it.
  localparam int HALF_DIGITS = HOST_W / DIGIT_W;
  localparam int LANE_DIGITS = 2;

  logic [WORD_W-1:0] regs_q[NUM_REGS];

  // Host word aligned to the register: the selected half sits at its digit position, so a
  // digit at or above DIGITS simply has no storage to land in or read from.
  logic [DIGIT_W*DIGITS_MAX-1:0] host_wide_rdata;
  logic [DIGIT_W*DIGITS_MAX-1:0] host_wide_wdata;
  logic [DIGITS_MAX-1:0] host_digit_we;

  assign rf.rd_data_a = regs_q[rf.rd_idx_a];
  assign rf.rd_data_b = regs_q[rf.rd_idx_b];

  always_comb begin
    host_wide_rdata = '0;
    host_wide_rdata[WORD_W-1:0] = regs_q[host.reg_idx];
  end

  assign host.rdata = host.half ? host_wide_rdata[2*HOST_W-1:HOST_W] : host_wide_rdata[HOST_W-1:0];

  assign host_wide_wdata = {host.wdata, host.wdata};

  always_comb begin
    for (int digit = 0; digit < DIGITS_MAX; digit++) begin
      host_digit_we[digit] = host.we
          && (host.half == (digit >= HALF_DIGITS))
          && host.byte_en[(digit % HALF_DIGITS) / LANE_DIGITS];
    end
  end

  // The Wishbone slave refuses register writes while the sequencer runs, so host and
  // sequencer writes never meet. Were they to, the sequencer's write would win for the
  // whole register and the host's digits would be lost. The sequencer never writes one
  // register on both ports (a double shift with rd == rs is an undefined encoding); port B
  // is given priority only so that the storage stays defined.
  always_ff @(posedge clk_i) begin
    for (int reg_num = 0; reg_num < NUM_REGS; reg_num++) begin
      for (int digit = 0; digit < DIGITS; digit++) begin
        if (host_digit_we[digit] && (host.reg_idx == REG_IDX_W'(reg_num))) begin
          regs_q[reg_num][DIGIT_W*digit+:DIGIT_W] <= host_wide_wdata[DIGIT_W*digit+:DIGIT_W];
        end
      end
      if (rf.we_b && (rf.wr_idx_b == REG_IDX_W'(reg_num))) begin
        regs_q[reg_num] <= rf.wr_data_b;
      end else if (rf.we_a && (rf.wr_idx_a == REG_IDX_W'(reg_num))) begin
        regs_q[reg_num] <= rf.wr_data_a;
      end
    end
  end

endmodule
