// pcom_wb_checker: the family's Wishbone front end (pcom_wb_front) at a companion block's top:
// req as the bus defines it, exactly one registered ACK or ERR per accepted request and
// none without one, ACK and ERR exclusive, wb_dat_o as the front end loads and holds it,
// and the cycle-abort rule.
module pcom_wb_checker (
    input logic                      clk_i,
    input logic                      rst_i,
    input logic                      wb_cyc_i,
    input logic                      wb_stb_i,
    input logic                      wb_we_i,
    input logic               [11:2] wb_adr_i,
    input logic               [ 3:0] wb_sel_i,
    input logic               [31:0] wb_dat_i,
    input logic               [31:0] wb_dat_o,
    input logic                      wb_ack_o,
    input logic                      wb_err_o,
          pcom_reg_if.monitor        reg_mon
);

  logic        response;
  logic        req_q;
  logic        refuse_q;
  logic        read_q;
  logic        cyc_q;
  logic [31:0] rdata_q;
  logic [31:0] dat_q;

  assign response = wb_ack_o | wb_err_o;

  // The request of the clock before, as the front end registers it; cleared by reset.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      req_q <= 1'b0;
    end else begin
      req_q <= reg_mon.req;
    end
  end

  // Plain pipeline copies; used only when req_q says they belong to a request.
  always_ff @(posedge clk_i) begin
    refuse_q <= reg_mon.refuse;
    read_q   <= ~reg_mon.we;
    cyc_q    <= wb_cyc_i;
    rdata_q  <= reg_mon.rdata;
  end

  // wb_dat_o as the front end leaves it at each edge: reset clears it (the family rule), so
  // the copy taken at a reset edge is 0, not the value before it.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      dat_q <= 32'h0;
    end else begin
      dat_q <= wb_dat_o;
    end
  end

  a_req_is_bus_request :
  assert property (@(posedge clk_i) disable iff (rst_i)
      reg_mon.req == (wb_cyc_i & wb_stb_i & ~wb_ack_o & ~wb_err_o));

  a_request_fields_passed :
  assert property (@(posedge clk_i) disable iff (rst_i)
      reg_mon.req |-> reg_mon.we == wb_we_i && reg_mon.adr == wb_adr_i && reg_mon.sel == wb_sel_i &&
      reg_mon.wdata == wb_dat_i);

  a_ack_err_exclusive :
  assert property (@(posedge clk_i) disable iff (rst_i) !(wb_ack_o && wb_err_o));

  // One response per accepted request, in the clock after it, and none without one.
  a_one_response_per_request :
  assert property (@(posedge clk_i) disable iff (rst_i) response == req_q);

  a_err_means_refused :
  assert property (@(posedge clk_i) disable iff (rst_i) response |-> wb_err_o == refuse_q);

  // A read that is answered ACK returns the register unit's data; ERR and writes load 0.
  a_response_data :
  assert property (@(posedge clk_i) disable iff (rst_i)
      response |-> wb_dat_o == ((read_q && !refuse_q) ? rdata_q : 32'h0));

  a_data_held_between_responses :
  assert property (@(posedge clk_i) disable iff (rst_i) !req_q |-> wb_dat_o == dat_q);

  // Cycle abort: a response never follows an edge at which CYC was low.
  a_no_response_after_cyc_low :
  assert property (@(posedge clk_i) disable iff (rst_i) response |-> cyc_q);

  a_reset_clears_responses :
  assert property (@(posedge clk_i) rst_i |=> !wb_ack_o && !wb_err_o && wb_dat_o == 32'h0);

endmodule
