// pvfd_regs: pundit_vfd's register unit. Address decode and refusal rules for the front
// end's requests, the register copies and their active copies (loaded at each frame
// boundary), the pending swap, the interrupt causes and the irq_o flop.
module pvfd_regs
  import pvfd_pkg::*;
#(
    parameter int GRIDS = GRIDS_DEFAULT
) (
    input  logic             clk_i,
    input  logic             rst_i,
           pcom_reg_if.regs  reg_port,
           pvfd_cfg_if.regs  cfg,
           pvfd_bank_if.regs bank,
           pvfd_fil_if.regs  fil,
    output logic             irq_o
);

  localparam int WORD_ADDR_W = ADDR_W - WORD_LSB;
  localparam logic [WORD_ADDR_W-1:0] WORD_BACK_FIRST = ADDR_BACK_FIRST[ADDR_W-1:WORD_LSB];
  localparam logic [WORD_ADDR_W-1:0] WORD_FRONT_FIRST = ADDR_FRONT_FIRST[ADDR_W-1:WORD_LSB];
  localparam logic [HOST_W-1:0] WORD_NONE = '0;
  localparam logic [CAUSE_W-1:0] CAUSES_NONE = '0;
  localparam logic [SLOT_LEN_W:0] ON_STEPS_MIN_WIDE = (SLOT_LEN_W + 1)'(ON_STEPS_MIN);
  localparam logic [BLANK_LEN_W-1:0] BLANK_LEN_FLOOR = BLANK_LEN_W'(BLANK_LEN_MIN);
  localparam logic [FIL_DEAD_W-1:0] FIL_DEAD_FLOOR = FIL_DEAD_W'(FIL_DEAD_MIN);
  localparam logic [PRESCALE_W-1:0] PRESCALE_FLOOR = PRESCALE_W'(PRESCALE_MIN);
  localparam logic [GRIDS_FIELD_W-1:0] GRIDS_WORD = GRIDS_FIELD_W'(GRIDS);

  // Address decode. The bank windows are entry offsets from their first word; an offset of
  // GRIDS or more, including an address below the window, is unmapped.
  logic [     ADDR_W-1:0] byte_addr;
  logic [WORD_ADDR_W-1:0] back_offset;
  logic [WORD_ADDR_W-1:0] front_offset;
  logic                   hit_ctrl;
  logic                   hit_status;
  logic                   hit_command;
  logic                   hit_irq_en;
  logic                   hit_irq_cause;
  logic                   hit_prescale;
  logic                   hit_slot;
  logic                   hit_bright;
  logic                   hit_fil_ctrl;
  logic                   hit_fil_time;
  logic                   hit_back;
  logic                   hit_front;
  logic                   mapped;

  assign byte_addr = {reg_port.adr, {WORD_LSB{1'b0}}};
  assign back_offset = reg_port.adr - WORD_BACK_FIRST;
  assign front_offset = reg_port.adr - WORD_FRONT_FIRST;
  assign hit_ctrl = byte_addr == ADDR_CTRL;
  assign hit_status = byte_addr == ADDR_STATUS;
  assign hit_command = byte_addr == ADDR_COMMAND;
  assign hit_irq_en = byte_addr == ADDR_IRQ_EN;
  assign hit_irq_cause = byte_addr == ADDR_IRQ_CAUSE;
  assign hit_prescale = byte_addr == ADDR_PRESCALE;
  assign hit_slot = byte_addr == ADDR_SLOT;
  assign hit_bright = byte_addr == ADDR_BRIGHT;
  assign hit_fil_ctrl = byte_addr == ADDR_FIL_CTRL;
  assign hit_fil_time = byte_addr == ADDR_FIL_TIME;
  assign hit_back = back_offset < WORD_ADDR_W'(GRIDS);
  assign hit_front = front_offset < WORD_ADDR_W'(GRIDS);
  assign mapped = hit_ctrl | hit_status | hit_command | hit_irq_en | hit_irq_cause
                | hit_prescale | hit_slot | hit_bright | hit_fil_ctrl | hit_fil_time
                | hit_back | hit_front;

  // Write data fields.
  logic [ PRESCALE_W-1:0] wr_prescale;
  logic [ SLOT_LEN_W-1:0] wr_slot_len;
  logic [BLANK_LEN_W-1:0] wr_blank_len;
  logic [   BRIGHT_W-1:0] wr_bright;
  logic [ FIL_HALF_W-1:0] wr_half;
  logic [ FIL_DEAD_W-1:0] wr_dead;
  logic                   wr_swap;

  assign wr_prescale  = reg_port.wdata[PRESCALE_LSB+:PRESCALE_W];
  assign wr_slot_len  = reg_port.wdata[SLOT_LEN_LSB+:SLOT_LEN_W];
  assign wr_blank_len = reg_port.wdata[BLANK_LEN_LSB+:BLANK_LEN_W];
  assign wr_bright    = reg_port.wdata[BRIGHT_LSB+:BRIGHT_W];
  assign wr_half      = reg_port.wdata[FIL_HALF_LSB+:FIL_HALF_W];
  assign wr_dead      = reg_port.wdata[FIL_DEAD_LSB+:FIL_DEAD_W];
  assign wr_swap      = reg_port.wdata[COMMAND_SWAP];

  // Refusals. A SLOT write needs B >= 1 and S - B >= 64 as unsigned values, checked as
  // S >= B + 64 one bit wider so that S <= B is refused too.
  logic swap_pending_q;
  logic write_refused;
  logic slot_illegal;
  logic fil_time_illegal;
  logic grant;
  logic grant_write;

  assign slot_illegal = (wr_blank_len < BLANK_LEN_FLOOR)
                      | ((SLOT_LEN_W + 1)'(wr_slot_len)
                         < ((SLOT_LEN_W + 1)'(wr_blank_len) + ON_STEPS_MIN_WIDE));
  assign fil_time_illegal = (wr_dead < FIL_DEAD_FLOOR) | (wr_dead >= wr_half);
  assign write_refused = (reg_port.sel != SEL_ALL)
                       | hit_status
                       | hit_front
                       | (hit_back & swap_pending_q)
                       | (hit_command & wr_swap & swap_pending_q)
                       | (hit_prescale & (wr_prescale < PRESCALE_FLOOR))
                       | (hit_slot & slot_illegal)
                       | (hit_fil_time & fil_time_illegal);
  assign reg_port.refuse = ~mapped | (reg_port.we & write_refused);
  assign grant = reg_port.req & ~reg_port.refuse;
  assign grant_write = grant & reg_port.we;

  // Register copies: what the host last wrote and reads back.
  logic                   scan_en_q;
  logic                   lzb_en_q;
  logic [ PRESCALE_W-1:0] prescale_q;
  logic [ SLOT_LEN_W-1:0] slot_len_q;
  logic [BLANK_LEN_W-1:0] blank_len_q;
  logic [   BRIGHT_W-1:0] bright_q;
  logic                   fil_en_q;
  logic [ FIL_HALF_W-1:0] half_q;
  logic [ FIL_DEAD_W-1:0] dead_q;
  logic [    CAUSE_W-1:0] irq_en_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      scan_en_q   <= 1'b0;
      lzb_en_q    <= 1'b0;
      prescale_q  <= PRESCALE_RESET;
      slot_len_q  <= SLOT_LEN_RESET;
      blank_len_q <= BLANK_LEN_RESET;
      bright_q    <= BRIGHT_RESET;
      fil_en_q    <= 1'b0;
      half_q      <= FIL_HALF_RESET;
      dead_q      <= FIL_DEAD_RESET;
      irq_en_q    <= CAUSES_NONE;
    end else if (grant_write) begin
      if (hit_ctrl) begin
        scan_en_q <= reg_port.wdata[CTRL_SCAN_EN];
        lzb_en_q  <= reg_port.wdata[CTRL_LZB_EN];
      end
      if (hit_prescale) begin
        prescale_q <= wr_prescale;
      end
      if (hit_slot) begin
        slot_len_q  <= wr_slot_len;
        blank_len_q <= wr_blank_len;
      end
      if (hit_bright) begin
        bright_q <= wr_bright;
      end
      if (hit_fil_ctrl) begin
        fil_en_q <= reg_port.wdata[FIL_CTRL_EN];
      end
      if (hit_fil_time) begin
        half_q <= wr_half;
        dead_q <= wr_dead;
      end
      if (hit_irq_en) begin
        irq_en_q <= reg_port.wdata[CAUSE_W-1:0];
      end
    end
  end

  // Active copies, loaded at every boundary edge from the register copies as they were before
  // it. The on-time is clamped here once, so the scanner compares against a ready value.
  logic [ PRESCALE_W-1:0] prescale_active_q;
  logic [ SLOT_LEN_W-1:0] slot_len_active_q;
  logic [BLANK_LEN_W-1:0] blank_len_active_q;
  logic [   BRIGHT_W-1:0] on_len_active_q;
  logic                   lzb_en_active_q;
  logic [   BRIGHT_W-1:0] on_room;
  logic [   BRIGHT_W-1:0] on_len_clamped;

  // A legal SLOT has S > B, so the difference does not wrap.
  assign on_room = slot_len_q - blank_len_q;
  assign on_len_clamped = (bright_q < on_room) ? bright_q : on_room;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      prescale_active_q  <= PRESCALE_RESET;
      slot_len_active_q  <= SLOT_LEN_RESET;
      blank_len_active_q <= BLANK_LEN_RESET;
      on_len_active_q    <= BRIGHT_RESET;
      lzb_en_active_q    <= 1'b0;
    end else if (cfg.boundary) begin
      prescale_active_q  <= prescale_q;
      slot_len_active_q  <= slot_len_q;
      blank_len_active_q <= blank_len_q;
      on_len_active_q    <= on_len_clamped;
      lzb_en_active_q    <= lzb_en_q;
    end
  end

  // Swap: a command sets the pending flag, the next boundary edge makes the swap. A command
  // is refused while the flag is set, so the two never meet at one edge.
  logic swap_now;

  assign swap_now = cfg.boundary & swap_pending_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      swap_pending_q <= 1'b0;
    end else if (swap_now) begin
      swap_pending_q <= 1'b0;
    end else if (grant_write & hit_command & wr_swap) begin
      swap_pending_q <= 1'b1;
    end
  end

  // Causes: sticky, cleared by writing one; an event at the clearing edge wins.
  logic [CAUSE_W-1:0] cause_q;
  logic [CAUSE_W-1:0] cause_set;
  logic [CAUSE_W-1:0] cause_clear;

  always_comb begin
    cause_set = CAUSES_NONE;
    cause_set[CAUSE_SWAP] = swap_now;
    cause_set[CAUSE_FRAME] = cfg.frame_start;
  end

  assign cause_clear = (grant_write & hit_irq_cause) ? reg_port.wdata[CAUSE_W-1:0] : CAUSES_NONE;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      cause_q <= CAUSES_NONE;
      irq_o   <= 1'b0;
    end else begin
      cause_q <= (cause_q & ~cause_clear) | cause_set;
      irq_o   <= |(cause_q & irq_en_q);
    end
  end

  // Read view: register copies, STATUS as it is in the accepting clock, bank entries.
  function automatic logic [HOST_W-1:0] word_of_entry(input entry_t entry);
    logic [HOST_W-1:0] word;
    word = WORD_NONE;
    word[ENTRY_SEG_MSB:ENTRY_SEG_LSB] = entry.body;
    word[ENTRY_DP] = entry.dp;
    word[ENTRY_COMMA] = entry.comma;
    word[ENTRY_RAW] = entry.raw;
    return word;
  endfunction

  always_comb begin
    reg_port.rdata = WORD_NONE;
    if (hit_ctrl) begin
      reg_port.rdata[CTRL_SCAN_EN] = scan_en_q;
      reg_port.rdata[CTRL_LZB_EN]  = lzb_en_q;
    end
    if (hit_status) begin
      reg_port.rdata[STATUS_SWAP_PENDING] = swap_pending_q;
      reg_port.rdata[STATUS_FRONT] = bank.front_sel;
      reg_port.rdata[STATUS_SCANNING] = cfg.scanning;
      reg_port.rdata[STATUS_FIL_RUNNING] = fil.running;
      reg_port.rdata[STATUS_GRID_MSB:STATUS_GRID_LSB] = cfg.grid_idx;
      reg_port.rdata[STATUS_GRIDS_MSB:STATUS_GRIDS_LSB] = GRIDS_WORD;
    end
    if (hit_irq_en) begin
      reg_port.rdata[CAUSE_W-1:0] = irq_en_q;
    end
    if (hit_irq_cause) begin
      reg_port.rdata[CAUSE_W-1:0] = cause_q;
    end
    if (hit_prescale) begin
      reg_port.rdata[PRESCALE_LSB+:PRESCALE_W] = prescale_q;
    end
    if (hit_slot) begin
      reg_port.rdata[SLOT_LEN_LSB+:SLOT_LEN_W]   = slot_len_q;
      reg_port.rdata[BLANK_LEN_LSB+:BLANK_LEN_W] = blank_len_q;
    end
    if (hit_bright) begin
      reg_port.rdata[BRIGHT_LSB+:BRIGHT_W] = bright_q;
    end
    if (hit_fil_ctrl) begin
      reg_port.rdata[FIL_CTRL_EN] = fil_en_q;
    end
    if (hit_fil_time) begin
      reg_port.rdata[FIL_HALF_LSB+:FIL_HALF_W] = half_q;
      reg_port.rdata[FIL_DEAD_LSB+:FIL_DEAD_W] = dead_q;
    end
    if (hit_back) begin
      reg_port.rdata = word_of_entry(bank.back_rentry);
    end
    if (hit_front) begin
      reg_port.rdata = word_of_entry(bank.front_rentry);
    end
  end

  // Display memory: the entry index is the offset within whichever window was hit.
  assign bank.idx = hit_front ? GRID_IDX_W'(front_offset) : GRID_IDX_W'(back_offset);
  assign bank.we = grant_write & hit_back;
  assign bank.wentry = '{
          raw: reg_port.wdata[ENTRY_RAW],
          comma: reg_port.wdata[ENTRY_COMMA],
          dp: reg_port.wdata[ENTRY_DP],
          body: reg_port.wdata[ENTRY_SEG_MSB:ENTRY_SEG_LSB]
      };
  assign bank.swap = swap_now;

  // Active copies and the enable to the scanner and the decoder.
  assign cfg.scan_en = scan_en_q;
  assign cfg.prescale = prescale_active_q;
  assign cfg.slot_len = slot_len_active_q;
  assign cfg.blank_len = blank_len_active_q;
  assign cfg.on_len = on_len_active_q;
  assign cfg.lzb_en = lzb_en_active_q;

  // The filament driver takes its timing from the register copies at each period start.
  assign fil.en = fil_en_q;
  assign fil.half = half_q;
  assign fil.dead = dead_q;

endmodule
