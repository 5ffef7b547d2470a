// Bound assertions for tg_demap: AXI4-Stream rules, reset behavior and the FIFO reserve
module tg_demap_checker #(
    parameter NS = 128
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   out_enable,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic [(NS/2-1)*32-1:0] m_axis_tdata,
    input logic [ (NS/2-1)*4-1:0] m_axis_tkeep,
    input logic                   m_axis_tlast,
    input logic                   m_axis_tuser,
    input logic                   write_beat,
    input logic                   write_close,
    input logic [            5:0] used
);

  // A presented beat stays until it is accepted
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  // Hard reset keeps the port quiet
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid);

  // Data beats only while output is enabled, and never into the reserved entry
  a_enable :
  assert property (@(posedge clk) disable iff (!rst_n) write_beat |-> out_enable);

  a_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) write_beat |-> used < 6'd31);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) used <= 6'd32);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_beat && write_close));

  c_close :
  cover property (@(posedge clk) write_close);

  c_stall :
  cover property (@(posedge clk) m_axis_tvalid && !m_axis_tready);

endmodule

bind tg_demap tg_demap_checker #(
    .NS(NS)
) u_tg_demap_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .out_enable   (out_enable),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .write_beat   (write_beat),
    .write_close  (write_close),
    .used         (used)
);
