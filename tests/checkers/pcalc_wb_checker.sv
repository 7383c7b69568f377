// pcalc_wb_checker: Wishbone B4 classic slave rules of the host interface at the top-level
// ports: one registered response per accepted strobe, ACK and ERR exclusive, none without a
// strobe, the specification's wait states (ERR after exactly one), zero read data with ERR,
// and the cycle abort: no response in a clock after an edge with CYC low.
module pcalc_wb_checker (
    input logic        clk_i,
    input logic        rst_i,
    input logic [ 1:0] wb_adr_page,  // wb_adr_i[11:10]; 00 is the program store
    input logic        wb_cyc_i,
    input logic        wb_stb_i,
    input logic        wb_we_i,
    input logic [31:0] wb_dat_o,
    input logic        wb_ack_o,
    input logic        wb_err_o
);

  // One wait state for every transfer; an acknowledged program-store read takes two. ERR
  // always takes one, a refused program-store read included.
  localparam int WAIT_STATES = 1;
  localparam int WAIT_STATES_STORE_READ = 2;
  localparam int AGE_W = 2;
  localparam logic [1:0] PAGE_PSTORE = 2'b00;

  logic             response;
  logic             accept;
  logic             cancel;
  logic             outstanding;
  logic [AGE_W-1:0] age;
  logic             accepted_we;
  logic             accepted_store;
  logic             store_read;

  assign response = wb_ack_o | wb_err_o;
  // The slave accepts a strobe only when no response is pending or on the bus.
  assign accept = wb_cyc_i & wb_stb_i & ~outstanding & ~response;
  // A master that drops CYC before the response ends the cycle: nothing is pending after it.
  assign cancel = outstanding & ~response & ~wb_cyc_i;
  assign store_read = accepted_store & ~accepted_we;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      outstanding    <= 1'b0;
      age            <= '0;
      accepted_we    <= 1'b0;
      accepted_store <= 1'b0;
    end else if (accept) begin
      outstanding    <= 1'b1;
      age            <= AGE_W'(1);
      accepted_we    <= wb_we_i;
      accepted_store <= (wb_adr_page == PAGE_PSTORE);
    end else if (response || cancel) begin
      outstanding <= 1'b0;
    end else if (outstanding && age != '1) begin
      age <= age + AGE_W'(1);
    end
  end

  a_ack_err_exclusive :
  assert property (@(posedge clk_i) disable iff (rst_i) !(wb_ack_o && wb_err_o));

  a_response_needs_strobe :
  assert property (@(posedge clk_i) disable iff (rst_i) response |-> outstanding);

  a_response_in_time :
  assert property (@(posedge clk_i) disable iff (rst_i)
      outstanding && !response |->
      (age < AGE_W'(store_read ? WAIT_STATES_STORE_READ : WAIT_STATES)));

  a_store_read_ack_two_waits :
  assert property (@(posedge clk_i) disable iff (rst_i)
      wb_ack_o && outstanding && store_read |-> age == AGE_W'(WAIT_STATES_STORE_READ));

  a_err_one_wait :
  assert property (@(posedge clk_i) disable iff (rst_i)
      wb_err_o |-> outstanding && age == AGE_W'(WAIT_STATES));

  a_err_read_zero :
  assert property (@(posedge clk_i) disable iff (rst_i)
      wb_err_o && outstanding && !accepted_we |-> wb_dat_o == '0);

  // Cycle abort: both outputs are flops, so the rule is on the clock after the CYC-low edge.
  a_no_response_after_cyc_low :
  assert property (@(posedge clk_i) disable iff (rst_i) !wb_cyc_i |=> !response)
  else $error("ACK or ERR in a clock after an edge with CYC low");

  // A cancelled program-store read leaves the read data register as it was.
  a_cancelled_read_keeps_data :
  assert property (@(posedge clk_i) disable iff (rst_i) cancel && store_read |=> $stable(wb_dat_o))
  else $error("wb_dat_o loaded for a cancelled program-store read");

endmodule
