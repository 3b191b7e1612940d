// lappet-rx: sixteen-channel D8PSK burst receiver
module lrx_top
  import lrx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ADC words
    input logic                    i_adc_valid,
    input logic signed [ADC_W-1:0] i_adc_i,
    input logic signed [ADC_W-1:0] i_adc_q,
    input logic signed [ADC_W-1:0] i_adc_b_i,
    input logic signed [ADC_W-1:0] i_adc_b_q,

    // Station time
    input logic [TIME_W-1:0] i_station_time,

    // APB4 completer
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    // AXI4 write address
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [           7:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic                  o_awlock,
    output logic [           3:0] o_awcache,
    output logic [           2:0] o_awprot,
    output logic [           3:0] o_awqos,
    output logic                  o_awvalid,
    input  logic                  i_awready,

    // AXI4 write data
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    output logic                  o_wvalid,
    input  logic                  i_wready,

    // AXI4 write response
    input  logic [AXI_ID_W-1:0] i_bid,
    input  logic [         1:0] i_bresp,
    input  logic                i_bvalid,
    output logic                o_bready,

    // Interrupt
    output logic o_irq
);

  frontend_cfg_t   frontend_cfg;
  backend_cfg_t    backend_cfg;
  backend_events_t backend_events;
  backend_status_t backend_status;
  logic            cf_valid;
  cf_sample_t      cf_sample;
  logic            input_overrun;
  adc_word_t       [NUM_ANTENNAS-1:0] adc_i;
  adc_word_t       [NUM_ANTENNAS-1:0] adc_q;

  assign adc_i[ANTENNA_A] = i_adc_i;
  assign adc_q[ANTENNA_A] = i_adc_q;
  assign adc_i[ANTENNA_B] = i_adc_b_i;
  assign adc_q[ANTENNA_B] = i_adc_b_q;

  lrx_frontend u_frontend (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_adc_valid    (i_adc_valid),
      .i_adc_i        (adc_i),
      .i_adc_q        (adc_q),
      .i_cfg          (frontend_cfg),
      .o_cf_valid     (cf_valid),
      .o_cf_sample    (cf_sample),
      .o_input_overrun(input_overrun)
  );

  lrx_backend u_backend (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cf_valid    (cf_valid),
      .i_cf_sample   (cf_sample),
      .i_station_time(i_station_time),
      .i_cfg         (backend_cfg),
      .o_awid        (o_awid),
      .o_awaddr      (o_awaddr),
      .o_awlen       (o_awlen),
      .o_awsize      (o_awsize),
      .o_awburst     (o_awburst),
      .o_awlock      (o_awlock),
      .o_awcache     (o_awcache),
      .o_awprot      (o_awprot),
      .o_awqos       (o_awqos),
      .o_awvalid     (o_awvalid),
      .i_awready     (i_awready),
      .o_wdata       (o_wdata),
      .o_wstrb       (o_wstrb),
      .o_wlast       (o_wlast),
      .o_wvalid      (o_wvalid),
      .i_wready      (i_wready),
      .i_bid         (i_bid),
      .i_bresp       (i_bresp),
      .i_bvalid      (i_bvalid),
      .o_bready      (o_bready),
      .o_events      (backend_events),
      .o_status      (backend_status)
  );

  lrx_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_frontend_cfg (frontend_cfg),
      .o_backend_cfg  (backend_cfg),
      .i_events       (backend_events),
      .i_status       (backend_status),
      .i_input_overrun(input_overrun),
      .o_irq          (o_irq)
  );

endmodule
