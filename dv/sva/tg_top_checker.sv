// Port protocol and output flag checks for tg_top
`include "tg_defs.vh"

module tg_top_checker #(
    parameter NS = 128
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       m_axis_tvalid,
    input wire                       m_axis_tready,
    input wire [`TG_TDATA_W(NS)-1:0] m_axis_tdata,
    input wire [`TG_TKEEP_W(NS)-1:0] m_axis_tkeep,
    input wire                       m_axis_tlast,
    input wire                       m_axis_tuser,
    input wire                       s_apb_psel,
    input wire                       s_apb_penable,
    input wire                       s_apb_pwrite,
    input wire [               15:0] s_apb_paddr,
    input wire [               31:0] s_apb_pwdata,
    input wire [               31:0] s_apb_prdata,
    input wire                       s_apb_pready,
    input wire                       s_apb_pslverr,
    input wire                       irq,
    input wire                       lock_down,
    input wire                       out_enable,
    input wire                       lock_window
);

  // Beat presentation tracking
  reg  reset_seen_reg;
  reg  held_reg;
  reg  lock_seen_reg;
  reg  disabled_seen_reg;
  wire new_beat;

  assign new_beat = m_axis_tvalid && !held_reg;

  // Synchronous reset settles the outputs from the second cycle of reset
  initial reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    reset_seen_reg <= !rst_n;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= 1'b0;
      lock_seen_reg <= 1'b1;
      disabled_seen_reg <= 1'b1;
    end else begin
      held_reg <= m_axis_tvalid && !m_axis_tready;
      // A lock counts against the next beat only while tg_demap is in RUN or holds a beat
      if (new_beat || !lock_window) begin
        lock_seen_reg <= lock_down && lock_window;
        disabled_seen_reg <= !out_enable && lock_window;
      end else begin
        lock_seen_reg <= lock_seen_reg || lock_down;
        disabled_seen_reg <= disabled_seen_reg || !out_enable;
      end
    end
  end

  // Quiet ports in reset
  a_reset_tvalid :
  assert property (@(posedge clk) !rst_n && reset_seen_reg |-> !m_axis_tvalid);
  a_reset_irq :
  assert property (@(posedge clk) !rst_n && reset_seen_reg |-> !irq);
  a_reset_pready :
  assert property (@(posedge clk) !rst_n && reset_seen_reg |-> !s_apb_pready);

  // AXI4-Stream: a presented beat holds until accepted
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);
  a_axis_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ));
  a_axis_keep_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tkeep
  ));
  a_axis_last_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tlast
  ));
  a_axis_user_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tuser
  ));
  a_axis_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ));

  // No unflagged beat while a lock is down or output is not enabled
  a_flag_lock_down :
  assert property (@(posedge clk) disable iff (!rst_n) new_beat && lock_seen_reg |-> m_axis_tuser);
  a_flag_out_enable :
  assert property (@(posedge clk) disable iff (!rst_n) new_beat && disabled_seen_reg |-> m_axis_tuser);

  // A lock that falls in the cycle a beat first appears flags that beat too
  a_flag_lock_down_now :
  assert property (@(posedge clk) disable iff (!rst_n) new_beat && lock_down |-> m_axis_tuser);

  // APB4 master side, checked so the testbench itself stays honest
  a_apb_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);
  a_apb_addr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !(s_apb_penable && s_apb_pready) |=> $stable(
      s_apb_paddr
  ));
  a_apb_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !(s_apb_penable && s_apb_pready) |=> $stable(
      s_apb_pwrite
  ));
  a_apb_wdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_pwrite && !(s_apb_penable && s_apb_pready) |=> $stable(
      s_apb_pwdata
  ));

  // APB4 slave side: zero wait states, clean read data. An access phase in the first cycle after
  // reset belongs to a transfer set up during reset and takes one wait state.
  a_apb_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable && $past(
      rst_n
  ) |-> s_apb_pready);
  a_apb_write_rdata :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable && s_apb_pwrite |-> s_apb_prdata == 32'd0);
  a_apb_error_rdata :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable && s_apb_pslverr |-> s_apb_prdata == 32'd0);
  a_apb_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable |-> !$isunknown(
      {s_apb_prdata, s_apb_pslverr}
  ));

  // Cover points
  c_beat_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);
  c_flagged_last :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tready && m_axis_tlast && m_axis_tuser);
  c_clean_last :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tready && m_axis_tlast && !m_axis_tuser);
  c_lock_drop_under_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready && lock_down && !m_axis_tuser);
  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable && s_apb_pslverr);

endmodule

bind tg_top tg_top_checker #(
    .NS(NS)
) u_tg_top_checker (
    .clk(clk),
    .rst_n(rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tkeep(m_axis_tkeep),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq),
    .lock_down(lock_down),
    .out_enable(out_enable),
    .lock_window(u_demap.write_run || (u_demap.used != 0))
);
