// pdrum_sensor: front end of one drum sensor. The asynchronous input passes the family's
// two-flop synchronizer and then the glitch filter, whose width the register unit sets;
// nothing else in the block samples the input.
module pdrum_sensor
  import pdrum_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_i,
    input logic                  sensor_i,
          pdrum_sensor_if.sensor sensor
);

  localparam int SENSOR_W = 1;
  localparam logic [SENSOR_W-1:0] SENSOR_IDLE = 1'b0;

  logic synced;

  pcalc_sync2 #(
      .WIDTH      (SENSOR_W),
      .RESET_VALUE(SENSOR_IDLE)
  ) u_sync (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .d_i  (sensor_i),
      .q_o  (synced)
  );

  pcom_glitch_filter #(
      .WIDTH_W(FILTER_W)
  ) u_filter (
      .clk_i  (clk_i),
      .rst_i  (rst_i),
      .d_i    (synced),
      .width_i(sensor.width),
      .level_o(sensor.level),
      .rise_o (sensor.rise)
  );

endmodule
