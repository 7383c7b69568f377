// pcom_wb_front: the companion blocks' Wishbone B4 classic front end. It turns a strobe into a
// one-clock request to the block's register unit and registers the answer: one wait state,
// exactly one ACK or ERR per accepted transfer. A classic master holds the request until the
// response, so nothing but the response and the read data is stored here.
module pcom_wb_front (
    input  logic                    clk_i,
    input  logic                    rst_i,
    input  logic             [11:2] wb_adr_i,
    input  logic             [ 3:0] wb_sel_i,
    input  logic                    wb_cyc_i,
    input  logic                    wb_stb_i,
    input  logic                    wb_we_i,
    input  logic             [31:0] wb_dat_i,
    output logic             [31:0] wb_dat_o,
    output logic                    wb_ack_o,
    output logic                    wb_err_o,
           pcom_reg_if.front        reg_port
);

  localparam int DATA_W = 32;
  localparam logic [DATA_W-1:0] DATA_NONE = '0;

  // A strobe still high in its response clock is the next transfer, taken one clock later.
  assign reg_port.req   = wb_cyc_i & wb_stb_i & ~wb_ack_o & ~wb_err_o;
  assign reg_port.adr   = wb_adr_i;
  assign reg_port.we    = wb_we_i;
  assign reg_port.sel   = wb_sel_i;
  assign reg_port.wdata = wb_dat_i;

  // The response flop sets only at an accepting edge, which saw CYC high, and clears at the
  // next edge, so no response is ever on the bus in a clock after CYC was low.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wb_ack_o <= 1'b0;
      wb_err_o <= 1'b0;
    end else begin
      wb_ack_o <= reg_port.req & ~reg_port.refuse;
      wb_err_o <= reg_port.req & reg_port.refuse;
    end
  end

  // Read data loads with every response, 0 for a write or a refusal, and holds in between.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wb_dat_o <= DATA_NONE;
    end else if (reg_port.req) begin
      if (~wb_we_i & ~reg_port.refuse) begin
        wb_dat_o <= reg_port.rdata;
      end else begin
        wb_dat_o <= DATA_NONE;
      end
    end
  end

endmodule
