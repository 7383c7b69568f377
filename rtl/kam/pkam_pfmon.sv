// pkam_pfmon: power-fail monitor. The supervisor's asynchronous warning passes the shared
// two-flop synchronizer; its rise sets POWER_FAIL and starts the grace counter, whose end
// locks the storage. The warning is latched: only a reset returns the monitor to WATCH.
module pkam_pfmon
  import pkam_pkg::*;
(
    input logic            clk_i,
    input logic            rst_i,
    input logic            pwr_fail_i,
          pkam_pf_if.pfmon pf_port
);

  localparam logic [GRACE_W-1:0] GRACE_NONE = '0;
  // The counter's last clock: the lock lands at the edge that ends it.
  localparam logic [GRACE_W-1:0] GRACE_LAST = GRACE_W'(1);

  logic                    pf_sync;
  logic                    pf_prev_q;
  logic                    pf_rise;
  logic                    lock_set;
  pf_state_e               mon_q;
  logic      [GRACE_W-1:0] left_q;

  pcalc_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .d_i  (pwr_fail_i),
      .q_o  (pf_sync)
  );

  assign pf_rise = pf_sync && !pf_prev_q;

  // A zero grace time locks at the rise's own edge; otherwise at the edge that ends the
  // clock in which the loaded count has run down to its last clock.
  assign lock_set = (mon_q == PF_WATCH && pf_rise && pf_port.grace == GRACE_NONE) ||
                    (mon_q == PF_GRACE && left_q == GRACE_LAST);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pf_prev_q <= 1'b0;
    end else begin
      pf_prev_q <= pf_sync;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mon_q  <= PF_WATCH;
      left_q <= GRACE_NONE;
    end else begin
      unique case (mon_q)
        PF_WATCH: begin
          if (lock_set) begin
            mon_q <= PF_LOCKED;
          end else if (pf_rise) begin
            mon_q  <= PF_GRACE;
            left_q <= pf_port.grace;
          end
        end
        PF_GRACE: begin
          if (lock_set) begin
            mon_q <= PF_LOCKED;
          end else begin
            left_q <= left_q - GRACE_LAST;
          end
        end
        PF_LOCKED: begin
        end
      endcase
    end
  end

  assign pf_port.pf_level = pf_sync;
  assign pf_port.pf_rise  = pf_rise;
  assign pf_port.warned   = mon_q != PF_WATCH;
  assign pf_port.lock_set = lock_set;

endmodule
