// pkam_ctrl: the keep-alive controller. Runs the clear after a cold start or a CLEAR command
// and the check after a warm start, one entry per clock, holds READY and LOCKED, and owns the
// storage port: it picks the entry read (sequence, host or scrubber) and the one write.
module pkam_ctrl
  import pkam_pkg::*;
#(
    parameter int WORDS = WORDS_DEFAULT
) (
    input logic              clk_i,
    input logic              rst_i,
    input logic              por_i,
          pkam_host_if.ctrl  host_port,
          pkam_store_if.ctrl store_port,
          pkam_enc_if.ctrl   enc_port,
          pkam_dec_if.user   dec_port,
          pkam_scrub_if.ctrl scrub_port,
          pkam_pf_if.ctrl    pf_port
);

  localparam logic [ENTRY_IDX_W-1:0] STEP_FIRST = '0;
  localparam logic [ENTRY_IDX_W-1:0] STEP_ONE = ENTRY_IDX_W'(1);
  // Entry WORDS holds the signature; the clear's last step rewrites it, the check's last
  // step reads it.
  localparam logic [ENTRY_IDX_W-1:0] SIGNATURE_ENTRY = ENTRY_IDX_W'(WORDS);
  localparam logic [ENTRY_IDX_W-1:0] CLEAR_LAST_STEP = ENTRY_IDX_W'(clear_clocks(WORDS) - 1);
  localparam logic [ENTRY_IDX_W-1:0] CHECK_LAST_STEP = ENTRY_IDX_W'(check_clocks(WORDS) - 1);
  localparam data_t ZERO_DATA = '0;

  ctl_state_e                   state_q;
  contents_e                    contents_q;
  logic       [ENTRY_IDX_W-1:0] step_q;
  logic                         failed_q;

  logic                         in_clear;
  logic                         in_check;
  logic                         clear_last;
  logic                         check_last;
  logic       [ENTRY_IDX_W-1:0] clear_entry;
  logic                         check_bad;
  logic                         scrub_write;
  logic                         write_enable;
  logic       [ENTRY_IDX_W-1:0] port_idx;
  code_t                        write_code;

  assign in_clear = state_q == CTL_CLEAR;
  assign in_check = state_q == CTL_CHECK;
  assign clear_last = step_q == CLEAR_LAST_STEP;
  assign check_last = step_q == CHECK_LAST_STEP;

  // The clear invalidates the signature first, then zeroes words 0 .. WORDS-1, then writes
  // the signature last, so a cut-short clear never leaves a valid signature.
  assign clear_entry = (step_q == STEP_FIRST || clear_last) ? SIGNATURE_ENTRY : step_q - STEP_ONE;

  // The check fails on any uncorrectable entry or when the signature entry does not decode
  // to the signature; the verdict of the last step counts as well as the ones before it.
  assign check_bad = failed_q || dec_port.uncorr || dec_port.data != SIGNATURE;

  // One read port: the sequences own it in CLEAR and CHECK, the host in any clock it
  // addresses the memory window, the scrubber otherwise. The one write always goes to the
  // entry read, so the write index is the read index.
  always_comb begin
    unique case (state_q)
      CTL_CLEAR: port_idx = clear_entry;
      CTL_CHECK: port_idx = step_q;
      CTL_READY, CTL_LOCKED: port_idx = host_port.host_sel ? host_port.host_idx : scrub_port.idx;
    endcase
  end

  assign scrub_port.run = state_q == CTL_READY;
  assign scrub_port.grant = state_q == CTL_READY && scrub_port.due && !host_port.host_sel;
  assign scrub_write = scrub_port.grant && dec_port.single;

  // The encoder sees the commit data unless the clear needs zero or the signature.
  always_comb begin
    if (in_clear) begin
      enc_port.data = clear_last ? SIGNATURE : ZERO_DATA;
    end else begin
      enc_port.data = host_port.commit_data;
    end
  end

  // Only host commits take the injection mask. LOCKED writes nothing, and neither does a
  // clock with a reset high.
  always_comb begin
    write_code = dec_port.code;
    unique case (state_q)
      CTL_CLEAR: begin
        write_enable = 1'b1;
        write_code   = enc_port.code;
      end
      CTL_CHECK: begin
        write_enable = dec_port.single;
      end
      CTL_READY: begin
        write_enable = host_port.commit || host_port.writeback || scrub_write;
        if (host_port.commit) begin
          write_code = enc_port.code ^ host_port.inject_mask;
        end
      end
      CTL_LOCKED: begin
        write_enable = 1'b0;
      end
    endcase
  end

  assign store_port.rd_idx  = port_idx;
  assign store_port.wr_idx  = port_idx;
  assign store_port.we      = write_enable && !rst_i;
  assign store_port.wr_code = write_code;

  // Sequencing. A lock moves every state to LOCKED at once; the clock before it completes
  // as usual (its write and counts stand) but raises no READY or MEMORY_LOST.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q    <= por_i ? CTL_CLEAR : CTL_CHECK;
      contents_q <= por_i ? CONTENTS_COLD : CONTENTS_KEPT;
      step_q     <= STEP_FIRST;
      failed_q   <= 1'b0;
    end else begin
      unique case (state_q)
        CTL_CLEAR: begin
          if (clear_last) begin
            state_q <= CTL_READY;
          end else begin
            step_q <= step_q + STEP_ONE;
          end
        end
        CTL_CHECK: begin
          if (dec_port.uncorr) begin
            failed_q <= 1'b1;
          end
          if (!check_last) begin
            step_q <= step_q + STEP_ONE;
          end else begin
            step_q   <= STEP_FIRST;
            failed_q <= 1'b0;
            if (check_bad) begin
              state_q <= CTL_CLEAR;
              if (!pf_port.lock_set) begin
                contents_q <= CONTENTS_LOST;
              end
            end else begin
              state_q <= CTL_READY;
            end
          end
        end
        CTL_READY: begin
          if (host_port.clear_req) begin
            state_q    <= CTL_CLEAR;
            step_q     <= STEP_FIRST;
            contents_q <= CONTENTS_CLEARED;
          end
        end
        CTL_LOCKED: begin
        end
      endcase
      if (pf_port.lock_set) begin
        state_q <= CTL_LOCKED;
      end
    end
  end

  assign host_port.state = state_q;
  assign host_port.contents = contents_q;
  assign host_port.ready_set = !pf_port.lock_set &&
                               ((in_clear && clear_last) || (in_check && check_last && !check_bad));
  assign host_port.lost_set = !pf_port.lock_set && in_check && check_last && check_bad;
  assign host_port.check_corr = in_check && dec_port.single;
  assign host_port.check_uncorr = in_check && dec_port.uncorr;

endmodule
