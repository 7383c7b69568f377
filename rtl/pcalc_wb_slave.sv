// pcalc_wb_slave: Wishbone B4 classic slave: address decode, ERR rules, the control/status
// word (CSR), IRQ enable and irq_o. ACK and ERR are registered: one wait state, two for a
// program-store read. A classic master holds STB, ADR, WE, SEL and DAT until the response,
// so the request needs no capture; dropping CYC first cancels a program-store read.
module pcalc_wb_slave
  import pcalc_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_i,
    input  logic                     [      11:2] wb_adr_i,
    input  logic                     [       3:0] wb_sel_i,
    input  logic                                  wb_cyc_i,
    input  logic                                  wb_stb_i,
    input  logic                                  wb_we_i,
    input  logic                     [HOST_W-1:0] wb_dat_i,
    output logic                     [HOST_W-1:0] wb_dat_o,
    output logic                                  wb_ack_o,
    output logic                                  wb_err_o,
    output logic                                  irq_o,
           pcalc_ctrl_if.host                     ctrl,
           pcalc_pstore_host_if.host              pstore,
           pcalc_rf_host_if.host                  rf,
           pcalc_key_if.host                      key
);

  localparam int ADDR_W = 12;
  localparam int WORD_LSB = 2;
  localparam int BYTE_W = 8;
  localparam logic [3:0] SEL_ALL = 4'b1111;
  // Byte lanes of the CSR: commands and IRQ_EN in one, the write-one-to-clear bits in
  // another, each acting only when its select is set.
  localparam int LANE_COMMAND = CSR_START / BYTE_W;
  localparam int LANE_W1C = CSR_CAUSE_LSB / BYTE_W;
  // Register-file words: R[n] low half at word offset 2n, high half at 2n + 1.
  localparam int RF_WORD_W = REG_IDX_W + 1;
  localparam int RF_HALF_BIT = 0;
  localparam int RF_IDX_LSB = 1;

  // Address decode.
  logic [ADDR_W-1:0] byte_addr;
  logic              hit_pstore;
  logic              hit_rf;
  logic              hit_csr;

  assign byte_addr  = {wb_adr_i, {WORD_LSB{1'b0}}};
  // The program store starts at address 0, so only its upper bound needs a compare.
  assign hit_pstore = byte_addr <= ADDR_PSTORE_LAST;
  assign hit_rf     = (byte_addr >= ADDR_RF_FIRST) && (byte_addr <= ADDR_RF_LAST);
  assign hit_csr    = byte_addr == ADDR_CSR;

  // Word offsets within the program store and register-file windows.
  logic [     PC_W-1:0] pstore_word;
  logic [RF_WORD_W-1:0] rf_word;

  assign pstore_word = PC_W'((byte_addr - ADDR_PSTORE_FIRST) >> WORD_LSB);
  assign rf_word = RF_WORD_W'((byte_addr - ADDR_RF_FIRST) >> WORD_LSB);

  // Accept and refuse. A transfer is accepted when no response is on the bus and no
  // program-store read is waiting for the RAM; a strobe held through its response is the
  // next transfer, accepted at the edge after the response clock.
  logic pstore_read_pending;
  logic accept;
  logic refuse;
  logic grant;
  logic grant_pstore_read;

  assign accept = wb_cyc_i & wb_stb_i & ~wb_ack_o & ~wb_err_o & ~pstore_read_pending;
  // The one-port store belongs to the sequencer while it runs; partial writes cannot be
  // made to a RAM with no byte write enables.
  assign refuse = ~(hit_pstore | hit_rf | hit_csr)
                | (hit_pstore & ctrl.running)
                | (hit_pstore & wb_we_i & (wb_sel_i != SEL_ALL))
                | (hit_rf & wb_we_i & ctrl.running);
  assign grant = accept & ~refuse;
  assign grant_pstore_read = grant & hit_pstore & ~wb_we_i;

  // Program store and register file ports: combinational in the accepting clock, so a
  // write lands and a read address is registered at the accepting edge.
  assign pstore.req = grant & hit_pstore;
  assign pstore.we = wb_we_i;
  assign pstore.addr = pstore_word;
  assign pstore.wdata = wb_dat_i;

  assign rf.reg_idx = rf_word[RF_IDX_LSB+:REG_IDX_W];
  assign rf.half = rf_word[RF_HALF_BIT];
  assign rf.we = grant & hit_rf & wb_we_i;
  assign rf.byte_en = wb_sel_i;
  assign rf.wdata = wb_dat_i;

  // CSR writes: strobes for one clock, acting at the accepting edge.
  logic csr_write;
  logic command_write;
  logic w1c_write;
  logic start_bit;
  logic step_bit;
  logic cont_bit;
  logic stop_bit;
  logic irq_en;

  assign csr_write = grant & hit_csr & wb_we_i;
  assign command_write = csr_write & wb_sel_i[LANE_COMMAND];
  assign w1c_write = csr_write & wb_sel_i[LANE_W1C];
  assign start_bit = wb_dat_i[CSR_START];
  assign step_bit = wb_dat_i[CSR_STEP];
  assign cont_bit = wb_dat_i[CSR_CONTINUE];
  assign stop_bit = wb_dat_i[CSR_STOP];

  // Commands that cannot act in the current run state are dropped here, and the run
  // commands are made exclusive in the specification's priority order, so the sequencer
  // sees at most one strobe and only one it must obey.
  assign ctrl.start = command_write & start_bit & ~ctrl.running;
  assign ctrl.step = command_write & step_bit & ~start_bit & ~ctrl.running;
  assign ctrl.cont = command_write & cont_bit & ~start_bit & ~step_bit & ~ctrl.running;
  assign ctrl.stop = command_write & stop_bit & ctrl.running;
  // START takes its entry address from the same write, whatever the byte selects.
  assign ctrl.entry = wb_dat_i[CSR_PC_MSB:CSR_PC_LSB];
  // Write-one-to-clear of the halt causes; START clears them in the sequencer, their owner.
  assign ctrl.cause_clear = {CAUSE_W{w1c_write}} & wb_dat_i[CSR_CAUSE_LSB+:CAUSE_W];
  assign key.overrun_clear = w1c_write & wb_dat_i[CSR_KEY_OVERRUN];
  // START drops the unread key at its own accepting edge, where the key register can still
  // tell a key accepted before START from one accepted at or after it.
  assign key.discard = ctrl.start;

  // CSR read view.
  logic [HOST_W-1:0] csr_word;

  always_comb begin
    csr_word = '0;
    csr_word[CSR_PC_MSB:CSR_PC_LSB] = ctrl.pc;
    csr_word[CSR_RUNNING] = ctrl.running;
    csr_word[CSR_IRQ_EN] = irq_en;
    csr_word[CSR_CAUSE_LSB+:CAUSE_W] = ctrl.cause;
    csr_word[CSR_KEY_OVERRUN] = key.overrun;
    csr_word[CSR_FLAG_C] = ctrl.flag_c;
    csr_word[CSR_FLAG_Z] = ctrl.flag_z;
    csr_word[CSR_FLAG_N] = ctrl.flag_n;
    csr_word[CSR_KEY_AVAIL] = key.avail;
    csr_word[CSR_KEY_CODE_MSB:CSR_KEY_CODE_LSB] = key.code;
  end

  // Read data for a response given at the accepting edge. Program-store reads load their
  // word one clock later, and refused transfers and writes return 0.
  logic [HOST_W-1:0] read_word;

  always_comb begin
    read_word = '0;
    if (grant & ~wb_we_i) begin
      if (hit_rf) begin
        read_word = rf.rdata;
      end else if (hit_csr) begin
        read_word = csr_word;
      end
    end
  end

  // Response: one ACK or ERR per accepted transfer, high for one clock. A master that drops
  // CYC before a program-store read is answered has ended the cycle, so that read gets none.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wb_ack_o <= 1'b0;
      wb_err_o <= 1'b0;
      pstore_read_pending <= 1'b0;
    end else begin
      wb_ack_o <= (grant & ~grant_pstore_read) | (pstore_read_pending & wb_cyc_i);
      wb_err_o <= accept & refuse;
      pstore_read_pending <= grant_pstore_read;
    end
  end

  // Read data register: loaded only when a response is loaded, held otherwise.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wb_dat_o <= '0;
    end else if (pstore_read_pending & wb_cyc_i) begin
      wb_dat_o <= pstore.rdata;
    end else if (accept) begin
      wb_dat_o <= read_word;
    end
  end

  // IRQ enable and the interrupt: a level, high while halted with IRQ_EN set, from a flop,
  // so it follows RUNNING and IRQ_EN one clock later.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      irq_en <= 1'b0;
      irq_o  <= 1'b0;
    end else begin
      if (command_write) begin
        irq_en <= wb_dat_i[CSR_IRQ_EN];
      end
      irq_o <= irq_en & ~ctrl.running;
    end
  end

endmodule
