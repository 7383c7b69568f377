// pvfd_scan: grid scanner. Prescaler, tick counter within the slot and slot (grid) counter,
// the frame boundary and frame start for the register unit, the anode unit's load and lit
// strobes, and the grid_o flops. All timing comes from the active copies in cfg.
module pvfd_scan
  import pvfd_pkg::*;
#(
    parameter int GRIDS = GRIDS_DEFAULT
) (
    input  logic                         clk_i,
    input  logic                         rst_i,
           pvfd_cfg_if.scan              cfg,
           pvfd_scan_if.scan             scan,
    output logic             [GRIDS-1:0] grid_o
);

  localparam int TICK_W = SLOT_LEN_W;
  // One bit wider than a tick count, so that blanking plus on-time cannot wrap.
  localparam int TICK_SUM_W = TICK_W + 1;
  localparam logic [GRID_IDX_W-1:0] SLOT_LAST = GRID_IDX_W'(GRIDS - 1);
  localparam logic [GRID_IDX_W-1:0] SLOT_FIRST = '0;
  localparam logic [PRESCALE_W-1:0] PRE_FIRST = '0;
  localparam logic [TICK_W-1:0] TICK_FIRST = '0;
  localparam logic [GRIDS-1:0] GRIDS_OFF = '0;

  scan_state_e                  state_q;
  logic        [PRESCALE_W-1:0] pre_q;
  logic        [    TICK_W-1:0] tick_q;
  logic        [GRID_IDX_W-1:0] slot_q;
  logic        [     GRIDS-1:0] grid_q;

  scan_state_e                  state_next;
  logic        [PRESCALE_W-1:0] pre_next;
  logic        [    TICK_W-1:0] tick_next;
  logic        [GRID_IDX_W-1:0] slot_next;

  logic                         running;
  logic                         pre_last;
  logic                         tick_last;
  logic                         frame_last;
  logic                         frame_start;
  logic                         lit_next;

  assign running = state_q == SCAN_RUN;
  // The prescaler counts 0 .. PRESCALE, so a tick is PRESCALE + 1 clocks.
  assign pre_last = pre_q == cfg.prescale;
  assign tick_last = tick_q == (cfg.slot_len - 1'b1);
  assign frame_last = running & pre_last & tick_last & (slot_q == SLOT_LAST);
  assign frame_start = cfg.scan_en & (~running | frame_last);

  // Every edge while idle or disabled is a boundary, as is the last edge of a frame: the
  // register unit loads the active copies and makes a pending swap there.
  assign cfg.boundary = ~running | ~cfg.scan_en | frame_last;
  assign cfg.frame_start = frame_start;
  assign cfg.scanning = running;
  assign cfg.grid_idx = slot_q;

  always_comb begin
    state_next = state_q;
    pre_next   = pre_q;
    tick_next  = tick_q;
    slot_next  = slot_q;
    if (frame_start) begin
      state_next = SCAN_RUN;
      pre_next   = PRE_FIRST;
      tick_next  = TICK_FIRST;
      slot_next  = SLOT_FIRST;
    end else if (~cfg.scan_en) begin
      state_next = SCAN_IDLE;
      pre_next   = PRE_FIRST;
      tick_next  = TICK_FIRST;
      slot_next  = SLOT_FIRST;
    end else if (running) begin
      if (pre_last) begin
        pre_next = PRE_FIRST;
        if (tick_last) begin
          tick_next = TICK_FIRST;
          // The last slot of a frame is a frame start above, so the slot never wraps here.
          slot_next = slot_q + 1'b1;
        end else begin
          tick_next = tick_q + 1'b1;
        end
      end else begin
        pre_next = pre_q + 1'b1;
      end
    end
  end

  // The slot's grid is on in ticks B .. B+ON-1. At a boundary edge the active copies change,
  // but the next tick is then 0 and B is at least 1, so the current copies give the same
  // answer.
  logic [TICK_SUM_W-1:0] on_end;

  assign on_end = TICK_SUM_W'(cfg.blank_len) + TICK_SUM_W'(cfg.on_len);
  assign lit_next = (state_next == SCAN_RUN)
                  & (tick_next >= cfg.blank_len)
                  & (TICK_SUM_W'(tick_next) < on_end);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q <= SCAN_IDLE;
      pre_q   <= PRE_FIRST;
      tick_q  <= TICK_FIRST;
      slot_q  <= SLOT_FIRST;
    end else begin
      state_q <= state_next;
      pre_q   <= pre_next;
      tick_q  <= tick_next;
      slot_q  <= slot_next;
    end
  end

  // The grid flops follow lit_next, so grid_o and the anode flops switch at the same edges.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      grid_q <= GRIDS_OFF;
    end else begin
      for (int k = 0; k < GRIDS; k++) begin
        grid_q[k] <= lit_next & (slot_next == GRID_IDX_W'(k));
      end
    end
  end

  // The anode unit loads the slot's pattern in the slot's first clock, inside the blanking.
  assign scan.grid_idx = slot_q;
  assign scan.pattern_load = running & (pre_q == PRE_FIRST) & (tick_q == TICK_FIRST);
  assign scan.lit_next = lit_next;
  assign grid_o = grid_q;

endmodule
