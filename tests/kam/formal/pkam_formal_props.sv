// pkam_formal_props: the kam chapter's ten formal properties and three lemmas, bound into
// pundit_kam with the Wishbone inputs, por_i, rst_i and pwr_fail_i free under the family's
// classic-master rule.
// Each property is one immediate assertion, checked outside reset unless it is about reset;
// expected codewords come from pkam_formal_twins_pkg, written from the chapter.
module pkam_formal_props
  import pkam_pkg::*;
  import pkam_formal_twins_pkg::*;
#(
    parameter int WORDS = WORDS_DEFAULT
) (
    input logic                           clk_i,
    input logic                           por_i,
    input logic                           rst_i,
    input logic         [           11:2] wb_adr_i,
    input logic         [            3:0] wb_sel_i,
    input logic                           wb_cyc_i,
    input logic                           wb_stb_i,
    input logic                           wb_we_i,
    input logic         [     HOST_W-1:0] wb_dat_i,
    input logic                           wb_ack_o,
    input logic                           wb_err_o,
    // Storage port and array.
    input logic                           store_we,
    input logic         [ENTRY_IDX_W-1:0] store_wr_idx,
    input code_t                          store_wr_code,
    input logic         [ENTRY_IDX_W-1:0] store_rd_idx,
    input code_t        [        WORDS:0] entries,
    // Register unit requests and controller state.
    input logic                           host_sel,
    input logic                           host_fetch,
    input logic         [ENTRY_IDX_W-1:0] host_idx,
    input logic                           commit,
    input data_t                          commit_data,
    input data_t                          enc_data,
    input logic         [ENTRY_IDX_W-1:0] enc_idx,
    input code_t                          inject_mask,
    input logic                           writeback,
    input logic                           check_corr,
    input logic                           check_uncorr,
    input ctl_state_e                     state,
    input logic         [ENTRY_IDX_W-1:0] step,
    input logic                           failed,
    input fetch_owner_e                   owner,
    input logic                           req,
    input logic                           refuse,
    input logic                           reads_storage,
    // Decoder and scrubber.
    input logic         [    CHECK_W-1:0] syndrome,
    input logic                           single,
    input logic                           uncorr,
    input data_t                          dec_data,
    input logic                           grant,
    input logic                           scrub_done
);

  localparam logic [ENTRY_IDX_W-1:0] SIGNATURE_ENTRY = ENTRY_IDX_W'(WORDS);
  localparam logic [ENTRY_IDX_W-1:0] STEP_FIRST = '0;
  localparam logic [ENTRY_IDX_W-1:0] STEP_LAST = ENTRY_IDX_W'(WORDS + 1);
  localparam data_t DATA_ZERO = '0;

  // The solver starts every register at any value except this one, so the first clock is
  // in reset and the proof covers every state reachable from reset. The initial value is
  // the formal start state, which a reset cannot give.
  /* verilator lint_off PROCASSINIT */
  logic                    past_valid_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic                    reset;
  logic                    response;
  logic                    strobe;
  logic                    window_read;
  // Classic master: the request of a strobe not yet answered.
  logic                    request_waiting_q;
  logic  [           11:2] held_adr_q;
  logic  [            3:0] held_sel_q;
  logic                    held_we_q;
  logic  [     HOST_W-1:0] held_dat_q;
  // p_read_wait: the bus model.
  logic                    fetched_q;
  logic                    expect_response_q;
  // p_commit_whole: the last clock's commit, and one entry watched, chosen freely once. The
  // codeword due is the chapter's stored form of the encoder's inputs, which the property
  // requires to be the commit data and the host's word: the same codeword, and the solver
  // meets the check-bit trees once, not as two circuits to compare.
  logic                    commit_seen_q;
  logic  [ENTRY_IDX_W-1:0] commit_idx_q;
  code_t                   commit_code_q;
  logic  [ENTRY_IDX_W-1:0] watch_q;
  code_t                   watch_code_q;
  // For the lemmas of p_commit_whole: the last edge did not write the watched entry.
  logic                    watch_kept_q;
  // p_ready_clean_check: an uncorrectable entry counted since the check started.
  logic                    check_failed_q;
  logic                    was_check_q;
  logic                    check_bad_q;
  // p_locked_sticky.
  logic                    was_locked_q;
  logic  [            7:0] writers;

  assign reset = por_i || rst_i;
  assign response = wb_ack_o || wb_err_o;
  assign strobe = wb_cyc_i && wb_stb_i && !response;
  assign window_read = wb_adr_i[11:MEM_WINDOW_LSB] == '0 && !wb_we_i;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    request_waiting_q <= !reset && strobe;
    held_adr_q <= wb_adr_i;
    held_sel_q <= wb_sel_i;
    held_we_q <= wb_we_i;
    held_dat_q <= wb_dat_i;
    watch_q <= watch_q;
    watch_code_q <= entries[watch_q];
    watch_kept_q <= !(store_we && store_wr_idx == watch_q);
    commit_seen_q <= !reset && commit;
    commit_idx_q <= host_idx;
    commit_code_q <= spec_stored(enc_data, enc_idx) ^ inject_mask;
    was_check_q <= !reset && state == CTL_CHECK;
    check_bad_q <= check_failed_q || check_uncorr || uncorr || dec_data != SPEC_SIGNATURE;
    was_locked_q <= !reset && state == CTL_LOCKED;
    if (reset) begin
      fetched_q <= 1'b0;
      expect_response_q <= 1'b0;
      check_failed_q <= 1'b0;
    end else begin
      // A memory-window read's fetch clock, then its answer clock; every other strobe is
      // answered in the clock after it.
      fetched_q <= strobe && window_read && !fetched_q;
      expect_response_q <= strobe && (!window_read || fetched_q);
      if (check_uncorr) begin
        check_failed_q <= 1'b1;
      end
    end
  end

  assign writers = {
    3'b000, state == CTL_CLEAR, check_corr, commit, writeback, scrub_done && single
  };

  always_comb begin
    if (!past_valid_q) begin
      m_reset_first : assume (reset);
    end
    m_watch_in_range : assume (watch_q <= SIGNATURE_ENTRY);
    if (past_valid_q) begin
      // With CYC high a strobe and its request stay unchanged until the response; the
      // master may drop CYC at any clock. The data is held only for a write.
      m_classic_hold :
      assume (!request_waiting_q || response || !wb_cyc_i || (wb_stb_i && wb_adr_i == held_adr_q
          && wb_sel_i == held_sel_q && wb_we_i == held_we_q
          && (!wb_we_i || wb_dat_i == held_dat_q)));

      p_no_write_locked_reset : assert (!(store_we && (reset || state == CTL_LOCKED)));
      p_locked_sticky : assert (!was_locked_q || state == CTL_LOCKED);
      p_ready_clean_check : assert (!(was_check_q && state == CTL_READY && check_bad_q));
      p_read_wait : assert (response == expect_response_q);
      p_commit_whole :
      assert ((!commit_seen_q || (entries[commit_idx_q] == commit_code_q
          && (watch_q == commit_idx_q || entries[watch_q] == watch_code_q)))
          && (reset || !commit || (store_we && enc_data == commit_data && enc_idx == host_idx)));
    end
    if (past_valid_q && !reset) begin
      p_clear_order :
      assert (state != CTL_CLEAR || (step == STEP_FIRST ? (store_we
          && store_wr_idx == SIGNATURE_ENTRY
          && store_wr_code == spec_stored(
          DATA_ZERO, SIGNATURE_ENTRY
      )) : step == STEP_LAST ?
          (store_we && store_wr_idx == SIGNATURE_ENTRY && store_wr_code == spec_stored(
          SPEC_SIGNATURE, SIGNATURE_ENTRY
      )) : !(store_we && store_wr_idx == SIGNATURE_ENTRY)));
      p_scrub_yields :
      assert (!(grant && host_sel) && (!(host_fetch && (state == CTL_READY
          || state == CTL_LOCKED)) || store_rd_idx == host_idx));
      p_one_writer : assert (spec_at_most_one(writers));
      p_verdict : assert (!(single && uncorr) && (!single || spec_is_column(syndrome)));
      p_tag_owner :
      assert ((!(check_corr || check_uncorr || (state == CTL_CHECK && store_we))
          || owner == FETCH_CHECK) && (!((req && window_read && !refuse && reads_storage)
          || writeback) || owner == FETCH_HOST) && (!scrub_done || owner == FETCH_SCRUB));
    end
    // Lemmas: invariants of every state after the first clock, reset clocks included, each
    // proved in the task whose induction it closes, never assumed.
    if (past_valid_q) begin
      // The check's failure flag and the checker's are set by the same check_uncorr and both
      // cleared by a reset, the only way into CHECK; the check leaves CHECK when it clears.
      l_check_failed : assert (state != CTL_CHECK || failed == check_failed_q);
      // watch_code_q loads the watched entry at every edge, and an entry changes only at an
      // edge that writes it.
      l_commit_kept : assert (!watch_kept_q || entries[watch_q] == watch_code_q);
      // A commit's clock has one write, and it goes to host_idx.
      l_commit_one_write : assert (!commit_seen_q || watch_q == commit_idx_q || watch_kept_q);
    end
  end

endmodule

bind pundit_kam pkam_formal_props #(
    .WORDS(WORDS)
) u_formal_props (
    .clk_i        (clk_i),
    .por_i        (por_i),
    .rst_i        (rst_i),
    .wb_adr_i     (wb_adr_i),
    .wb_sel_i     (wb_sel_i),
    .wb_cyc_i     (wb_cyc_i),
    .wb_stb_i     (wb_stb_i),
    .wb_we_i      (wb_we_i),
    .wb_dat_i     (wb_dat_i),
    .wb_ack_o     (wb_ack_o),
    .wb_err_o     (wb_err_o),
    .store_we     (store_bus.we),
    .store_wr_idx (store_bus.wr_idx),
    .store_wr_code(store_bus.wr_code),
    .store_rd_idx (store_bus.rd_idx),
    .entries      (u_store.entries),
    .host_sel     (host_bus.host_sel),
    .host_fetch   (host_bus.host_fetch),
    .host_idx     (host_bus.host_idx),
    .commit       (host_bus.commit),
    .commit_data  (host_bus.commit_data),
    .enc_data     (enc_bus.data),
    .enc_idx      (enc_bus.idx),
    .inject_mask  (host_bus.inject_mask),
    .writeback    (host_bus.writeback),
    .check_corr   (host_bus.check_corr),
    .check_uncorr (host_bus.check_uncorr),
    .state        (host_bus.state),
    .step         (u_ctrl.step_q),
    .failed       (u_ctrl.failed_q),
    .owner        (u_ctrl.owner_q),
    .req          (reg_bus.req),
    .refuse       (reg_bus.refuse),
    .reads_storage(u_regs.reads_storage),
    .syndrome     (dec_bus.syndrome),
    .single       (dec_bus.single),
    .uncorr       (dec_bus.uncorr),
    .dec_data     (dec_bus.data),
    .grant        (scrub_bus.grant),
    .scrub_done   (scrub_bus.done)
);
