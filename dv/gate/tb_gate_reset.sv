// Reset of the synthesized tg_top from unknown register contents
`timescale 1ns / 1ps

module tb_gate_reset #(
    parameter NS = 8,
    parameter RESET_CYCLES = 8,
    parameter RUN_CYCLES = 256
);

  localparam ADC_W = NS * 8;
  localparam TDATA_W = (NS / 2 - 1) * 32;
  localparam TKEEP_W = (NS / 2 - 1) * 4;
  localparam [31:0] ID_VALUE = 32'h5447_0100 | NS;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               s_adc_valid = 1'b0;
  logic [  ADC_W-1:0] s_adc_xi_data = '0;
  logic [  ADC_W-1:0] s_adc_xq_data = '0;
  logic [  ADC_W-1:0] s_adc_yi_data = '0;
  logic [  ADC_W-1:0] s_adc_yq_data = '0;
  logic               m_axis_tready = 1'b1;
  logic               s_apb_psel = 1'b0;
  logic               s_apb_penable = 1'b0;
  logic               s_apb_pwrite = 1'b0;
  logic [       15:0] s_apb_paddr = '0;
  logic [       31:0] s_apb_pwdata = '0;
  logic [        3:0] s_apb_pstrb = '0;
  logic [        2:0] s_apb_pprot = '0;
  wire                m_axis_tvalid;
  wire  [TDATA_W-1:0] m_axis_tdata;
  wire  [TKEEP_W-1:0] m_axis_tkeep;
  wire                m_axis_tlast;
  wire                m_axis_tuser;
  wire  [       31:0] s_apb_prdata;
  wire                s_apb_pready;
  wire                s_apb_pslverr;
  wire                irq;

  integer             errors = 0;
  integer             cycle = 0;

  always #0.9375 clk = ~clk;

  // The RTL takes the bench's NS, and the flat netlist has no parameter
`ifdef GATE_RTL
  tg_top #(
      .NS(NS)
  ) u_dut (
`else
  tg_top u_dut (
`endif
      .clk          (clk),
      .rst_n        (rst_n),
      .s_adc_valid  (s_adc_valid),
      .s_adc_xi_data(s_adc_xi_data),
      .s_adc_xq_data(s_adc_xq_data),
      .s_adc_yi_data(s_adc_yi_data),
      .s_adc_yq_data(s_adc_yq_data),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  wire [5:0] controls = {
    m_axis_tvalid, m_axis_tlast, m_axis_tuser, s_apb_pready, s_apb_pslverr, irq
  };

  // Outputs are sampled shortly after each rising edge
  task automatic check_known(input string phase);
    if ($isunknown(controls)) begin
      errors++;
      if (errors <= 20)
        $display(
            "cycle %0d %s: tvalid %b tlast %b tuser %b pready %b pslverr %b irq %b",
            cycle,
            phase,
            m_axis_tvalid,
            m_axis_tlast,
            m_axis_tuser,
            s_apb_pready,
            s_apb_pslverr,
            irq
        );
    end
  endtask

  task automatic next_cycle();
    @(posedge clk);
    cycle++;
    #0.1;
  endtask

  // ADC traffic with one idle cycle in 1,024
  always @(posedge clk) begin
    if (rst_n) begin
      s_adc_valid   <= (cycle % 1024) != 1023;
      s_adc_xi_data <= {NS{$urandom}};
      s_adc_xq_data <= {NS{$urandom}};
      s_adc_yi_data <= {NS{$urandom}};
      s_adc_yq_data <= {NS{$urandom}};
    end
  end

  initial begin
    #0.1;
    repeat (RESET_CYCLES) next_cycle();
    check_known("in reset");
    if (m_axis_tvalid !== 1'b0 || irq !== 1'b0 || s_apb_pready !== 1'b0 || s_apb_pslverr !== 1'b0) begin
      errors++;
      $display("cycle %0d in reset: tvalid, irq, pready and pslverr must be low", cycle);
    end

    // ID read set up in the first cycle after reset, which takes no wait state
    rst_n       = 1'b1;
    s_apb_psel  = 1'b1;
    s_apb_paddr = 16'h0000;
    next_cycle();
    check_known("APB setup");
    s_apb_penable = 1'b1;
    #0.7;
    check_known("APB access");
    if (s_apb_pready !== 1'b1 || s_apb_pslverr !== 1'b0 || s_apb_prdata !== ID_VALUE) begin
      errors++;
      $display("cycle %0d: ID read gave pready %b pslverr %b data %h, expected %h", cycle, s_apb_pready,
               s_apb_pslverr, s_apb_prdata, ID_VALUE);
    end
    next_cycle();
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;

    repeat (RUN_CYCLES) begin
      check_known("after reset");
      next_cycle();
    end

    if (errors == 0) $display("gate reset: PASS, controls known from reset through %0d cycles", cycle);
    else $error("gate reset: FAIL, %0d samples with an unknown or wrong control output", errors);
    $finish;
  end

endmodule
