`include "tg_defs.vh"

// Tap accumulators of the four equalizer filters. They take the block update, the centering
// shift, the Y reload from the X filters and the reset to one of three center starts, and
// present the top 14 bits of each accumulator to the filters, together with the value they take
// at the next clock for the filters' own copies.
module tg_mimo_taps #(
    parameter SAT_GROUPS = 15
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 taps_reset,
    input  wire [                          1:0] taps_start,
    input  wire                                 y_restart,
    input  wire                                 apply,
    input  wire                                 shift_late,
    input  wire                                 shift_early,
    input  wire [4*`TG_NTAP*2*`TG_UPDATE_W-1:0] delta_fixed,
    input  wire [4*`TG_NTAP*2*`TG_UPDATE_W-1:0] delta_step,
    input  wire [             4*`TG_NTAP*2-1:0] step_select,
    output wire [      4*`TG_NTAP*2*`TG_TW-1:0] taps,
    output wire [      4*`TG_NTAP*2*`TG_TW-1:0] taps_next,
    output wire [               SAT_GROUPS-1:0] sat_toggle
);

  localparam NTAP = `TG_NTAP;
  localparam TW = `TG_TW;
  localparam ACCW = 24;
  localparam FRAC = ACCW - TW;
  localparam NCOEF = 4 * NTAP * 2;
  localparam DW = `TG_UPDATE_W;
  localparam SW = DW + 1;
  localparam [ACCW-1:0] SPIKE = 24'd4044 << FRAC;
  // Spike turned by 22.5 degrees, 4044 cos and 4044 sin of pi/8
  localparam [ACCW-1:0] SPIKE_COS = 24'd3736 << FRAC;
  localparam [ACCW-1:0] SPIKE_SIN = 24'd1548 << FRAC;
  localparam [ACCW-1:0] SPIKE_SIN_NEG = -(24'd1548 << FRAC);
  localparam [1:0] START_CIRCULAR_AXIS = 2'd1;
  localparam [1:0] START_DIAGONAL_AXIS = 2'd2;
  localparam signed [SW-1:0] ACC_MAX = (1 <<< (ACCW - 1)) - 1;
  localparam signed [SW-1:0] ACC_MIN = -(1 <<< (ACCW - 1));
  localparam FILTER_XX = 0;
  localparam FILTER_XY = 1;
  localparam FILTER_YX = 2;
  localparam FILTER_YY = 3;
  localparam SPIKE_XX = (FILTER_XX * NTAP + `TG_CENTER_TAP) * 2;
  localparam SPIKE_YY = (FILTER_YY * NTAP + `TG_CENTER_TAP) * 2;
  localparam SPIKE_XY = (FILTER_XY * NTAP + `TG_CENTER_TAP) * 2;
  localparam SPIKE_YX = (FILTER_YX * NTAP + `TG_CENTER_TAP) * 2;
  localparam NGROUP = SAT_GROUPS;
  localparam GROUP_LOG2 = 3;

  reg [  ACCW-1:0] acc_reg        [0:NCOEF-1];
  reg [  ACCW-1:0] acc_next       [0:NCOEF-1];
  reg [  ACCW-1:0] reloaded       [0:NCOEF-1];
  reg [NGROUP-1:0] saturated;
  reg [NGROUP-1:0] sat_toggle_reg;

  function [TW-1:0] negate;
    input [TW-1:0] value;
    begin
      if (value == {1'b1, {(TW - 1) {1'b0}}}) begin
        negate = {1'b0, {(TW - 1) {1'b1}}};
      end else begin
        negate = -value;
      end
    end
  endfunction

  // Center starts: the plain spike, the spike turned about the circular Stokes axis (a linear
  // rotation) and turned about the 45 degree axis, so the Y filters stay the restart mirror of X
  function [ACCW-1:0] start_value;
    input integer index;
    input [1:0] start;
    begin
      start_value = {ACCW{1'b0}};
      case (start)
        START_CIRCULAR_AXIS: begin
          if (index == SPIKE_XX || index == SPIKE_YY) start_value = SPIKE_COS;
          if (index == SPIKE_XY) start_value = SPIKE_SIN;
          if (index == SPIKE_YX) start_value = SPIKE_SIN_NEG;
        end
        START_DIAGONAL_AXIS: begin
          if (index == SPIKE_XX || index == SPIKE_YY) start_value = SPIKE_COS;
          if (index == SPIKE_XY + 1 || index == SPIKE_YX + 1) start_value = SPIKE_SIN;
        end
        default: begin
          if (index == SPIKE_XX || index == SPIKE_YY) start_value = SPIKE;
        end
      endcase
    end
  endfunction

  integer f;
  integer k;
  integer c;
  integer idx;
  reg [TW-1:0] mirror;
  reg [ACCW-1:0] acc_fixed;
  reg [ACCW-1:0] acc_step;
  reg sat_fixed;
  reg sat_step;

  // Y reload from the mirrored X taps, hyy from hxx and hyx from hxy
  always @* begin
    mirror = {TW{1'b0}};
    for (f = 0; f < 4; f = f + 1) begin
      for (k = 0; k < NTAP; k = k + 1) begin
        for (c = 0; c < 2; c = c + 1) begin
          idx = (f * NTAP + k) * 2 + c;
          reloaded[idx] = acc_reg[idx];
          if (y_restart && f >= FILTER_YX) begin
            mirror = acc_reg[((3-f)*NTAP+(NTAP-1-k))*2+c][ACCW-1:FRAC];
            if ((f == FILTER_YY) == (c == 1)) begin
              mirror = negate(mirror);
            end
            reloaded[idx] = {mirror, {FRAC{1'b0}}};
          end
        end
      end
    end
  end

  // Both updates are summed and saturated, and the step source is chosen after that, so that
  // the select registers drive only the last multiplexers ahead of the accumulators. Each sum is
  // a carry-select add, because one 27-bit ripple chain ahead of the saturation flags is late.
  localparam SUM_LOW = 12;
  localparam SUM_HIGH = SW - SUM_LOW;

  function [ACCW:0] add_saturate;
    input [ACCW-1:0] acc;
    input [DW-1:0] update;
    reg [SW-1:0] acc_wide;
    reg [SW-1:0] update_wide;
    reg [SUM_LOW:0] low;
    reg [SUM_HIGH-1:0] high_0;
    reg [SUM_HIGH-1:0] high_1;
    reg signed [SW-1:0] total;
    begin
      acc_wide = {{(SW - ACCW) {acc[ACCW-1]}}, acc};
      update_wide = {update[DW-1], update};
      low = {1'b0, acc_wide[SUM_LOW-1:0]} + {1'b0, update_wide[SUM_LOW-1:0]};
      high_0 = acc_wide[SW-1:SUM_LOW] + update_wide[SW-1:SUM_LOW];
      high_1 = acc_wide[SW-1:SUM_LOW] + update_wide[SW-1:SUM_LOW] + {{(SUM_HIGH - 1) {1'b0}}, 1'b1};
      total = {low[SUM_LOW] ? high_1 : high_0, low[SUM_LOW-1:0]};
      if (total > ACC_MAX) begin
        add_saturate = {1'b1, ACC_MAX[ACCW-1:0]};
      end else if (total < ACC_MIN) begin
        add_saturate = {1'b1, ACC_MIN[ACCW-1:0]};
      end else begin
        add_saturate = {1'b0, total[ACCW-1:0]};
      end
    end
  endfunction

  // A centering shift moves the reloaded Y taps with the rest and drops the update
  always @* begin
    saturated = {NGROUP{1'b0}};
    acc_fixed = {ACCW{1'b0}};
    acc_step  = {ACCW{1'b0}};
    sat_fixed = 1'b0;
    sat_step  = 1'b0;
    for (f = 0; f < 4; f = f + 1) begin
      for (k = 0; k < NTAP; k = k + 1) begin
        for (c = 0; c < 2; c = c + 1) begin
          idx = (f * NTAP + k) * 2 + c;
          acc_next[idx] = reloaded[idx];
          if (shift_late) begin
            acc_next[idx] = (k + 2 < NTAP) ? reloaded[idx+4] : {ACCW{1'b0}};
          end else if (shift_early) begin
            acc_next[idx] = (k >= 2) ? reloaded[idx-4] : {ACCW{1'b0}};
          end else if (apply && !(y_restart && f >= FILTER_YX)) begin
            {sat_fixed, acc_fixed} = add_saturate(acc_reg[idx], delta_fixed[idx*DW+:DW]);
            {sat_step, acc_step} = add_saturate(acc_reg[idx], delta_step[idx*DW+:DW]);
            acc_next[idx] = step_select[idx] ? acc_step : acc_fixed;
            if (step_select[idx] ? sat_step : sat_fixed) begin
              saturated[idx>>GROUP_LOG2] = 1'b1;
            end
          end

          // Restart from a center start
          if (taps_reset) begin
            acc_next[idx] = start_value(idx, taps_start);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (idx = 0; idx < NCOEF; idx = idx + 1) begin
      acc_reg[idx] <= (!rst_n) ? ((idx == SPIKE_XX || idx == SPIKE_YY) ? SPIKE : {ACCW{1'b0}})
          : acc_next[idx];
    end
    if (!rst_n) begin
      sat_toggle_reg <= {NGROUP{1'b0}};
    end else if (!taps_reset) begin
      sat_toggle_reg <= sat_toggle_reg ^ saturated;
    end
  end

  genvar g;
  generate
    for (g = 0; g < NCOEF; g = g + 1) begin : g_taps
      localparam [ACCW-1:0] START = (g == SPIKE_XX || g == SPIKE_YY) ? SPIKE : {ACCW{1'b0}};
      assign taps[g*TW+:TW] = acc_reg[g][ACCW-1:FRAC];
      assign taps_next[g*TW+:TW] = rst_n ? acc_next[g][ACCW-1:FRAC] : START[ACCW-1:FRAC];
    end
  endgenerate

  assign sat_toggle = sat_toggle_reg;

endmodule
