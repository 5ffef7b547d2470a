// Netlist of tg_top under the top-level C++ testbench, one eval() of the testbench a step
`timescale 1ns / 1ps

module tb_gate_clean #(
    parameter NS = 8
);

  localparam ADC_W = NS * 8;
  localparam TDATA_W = (NS / 2 - 1) * 32;
  localparam TKEEP_W = (NS / 2 - 1) * 4;

  import "DPI-C" context task gate_run(
    input string args,
    output int status
  );
  export "DPI-C" task gate_eval;
  import "DPI-C" function void gate_sample(
    input bit m_axis_tvalid,
    input bit [TDATA_W-1:0] m_axis_tdata,
    input bit [TKEEP_W-1:0] m_axis_tkeep,
    input bit m_axis_tlast,
    input bit m_axis_tuser,
    input bit [31:0] s_apb_prdata,
    input bit s_apb_pready,
    input bit s_apb_pslverr,
    input bit irq,
    input int unknown_controls,
    input int unknown_data
  );

  bit               clk;
  bit               rst_n;
  bit               s_adc_valid;
  bit [  ADC_W-1:0] s_adc_xi_data;
  bit [  ADC_W-1:0] s_adc_xq_data;
  bit [  ADC_W-1:0] s_adc_yi_data;
  bit [  ADC_W-1:0] s_adc_yq_data;
  bit               m_axis_tready;
  bit               s_apb_psel;
  bit               s_apb_penable;
  bit               s_apb_pwrite;
  bit [       15:0] s_apb_paddr;
  bit [       31:0] s_apb_pwdata;
  bit [        3:0] s_apb_pstrb;
  bit [        2:0] s_apb_pprot;
  wire              m_axis_tvalid;
  wire [TDATA_W-1:0] m_axis_tdata;
  wire [TKEEP_W-1:0] m_axis_tkeep;
  wire              m_axis_tlast;
  wire              m_axis_tuser;
  wire [      31:0] s_apb_prdata;
  wire              s_apb_pready;
  wire              s_apb_pslverr;
  wire              irq;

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

  // plusargs that the testbench reads
  function automatic string bench_args();
    string value;
    string args = "";
    if ($value$plusargs("test=%s", value)) args = {args, " +test=", value};
    if ($value$plusargs("stim=%s", value)) args = {args, " +stim=", value};
    if ($value$plusargs("seed=%s", value)) args = {args, " +seed=", value};
    if ($value$plusargs("lock_limit=%s", value)) args = {args, " +lock_limit=", value};
    if ($value$plusargs("watchdog=%s", value)) args = {args, " +watchdog=", value};
    return args;
  endfunction

  // One eval() of the testbench. Inputs change before the clock, so no register samples a
  // changing input.
  task automatic gate_eval(
      input bit step_clk,
      input bit step_rst_n,
      input bit step_adc_valid,
      input bit [ADC_W-1:0] step_adc_xi_data,
      input bit [ADC_W-1:0] step_adc_xq_data,
      input bit [ADC_W-1:0] step_adc_yi_data,
      input bit [ADC_W-1:0] step_adc_yq_data,
      input bit step_axis_tready,
      input bit step_apb_psel,
      input bit step_apb_penable,
      input bit step_apb_pwrite,
      input bit [15:0] step_apb_paddr,
      input bit [31:0] step_apb_pwdata,
      input bit [3:0] step_apb_pstrb,
      input bit [2:0] step_apb_pprot
  );
    rst_n = step_rst_n;
    s_adc_valid = step_adc_valid;
    s_adc_xi_data = step_adc_xi_data;
    s_adc_xq_data = step_adc_xq_data;
    s_adc_yi_data = step_adc_yi_data;
    s_adc_yq_data = step_adc_yq_data;
    m_axis_tready = step_axis_tready;
    s_apb_psel = step_apb_psel;
    s_apb_penable = step_apb_penable;
    s_apb_pwrite = step_apb_pwrite;
    s_apb_paddr = step_apb_paddr;
    s_apb_pwdata = step_apb_pwdata;
    s_apb_pstrb = step_apb_pstrb;
    s_apb_pprot = step_apb_pprot;
    #0.5;
    clk = step_clk;
    #0.5;
    gate_sample(m_axis_tvalid, m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser, s_apb_prdata, s_apb_pready,
                s_apb_pslverr, irq,
                $isunknown({m_axis_tvalid, m_axis_tlast, m_axis_tuser, s_apb_pready, s_apb_pslverr, irq}),
                m_axis_tvalid === 1'b1 && $isunknown({m_axis_tdata, m_axis_tkeep}));
  endtask

  initial begin
    int status;
    gate_run(bench_args(), status);
    if (status != 0) $error("gate clean: testbench status %0d", status);
    $finish;
  end

endmodule
