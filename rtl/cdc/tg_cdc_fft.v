`include "tg_defs.vh"

// In-cycle P-point transform, decimation in frequency (INV = 0) or its
// transpose for the inverse (INV = 1). The forward stages run radix 4 from the
// full length down, with one radix-2 stage last when log2(P) is odd, and leave
// the bins digit reversed. The inverse runs the same stages backwards, takes
// digit-reversed bins and returns natural order. Every butterfly that feeds a
// twiddle, which is all of the inverse, hands its result to the twiddle's input
// register, so the inverse output is not registered here.
module tg_cdc_fft #(
    parameter P   = 16,
    parameter W   = 15,
    parameter INV = 0,
    parameter OW  = (INV != 0) ? W : W + $clog2(P)
) (
    input  wire              clk,
    input  wire [ P*2*W-1:0] in_data,
    output wire [P*2*OW-1:0] out_data
);
  localparam LOG_P = $clog2(P);
  localparam STAGES = (LOG_P + 1) / 2;

  genvar step;
  generate
    if (INV == 0) begin : g_forward
      for (step = 0; step < STAGES; step = step + 1) begin : g_stage
        localparam RADIX = (step == STAGES - 1 && (LOG_P % 2) == 1) ? 2 : 4;
        localparam LENGTH = P >> (2 * step);
        localparam IN_W = W + 2 * step;
        localparam OUT_W = IN_W + $clog2(RADIX);
        wire [ P*2*IN_W-1:0] stage_in;
        wire [P*2*OUT_W-1:0] butterfly_out;
        wire [P*2*OUT_W-1:0] stage_out;

        if (step == 0) begin : g_first
          assign stage_in = in_data;
        end else begin : g_next
          assign stage_in = g_stage[step-1].stage_out;
        end

        tg_cdc_bfly #(
            .P      (P),
            .L      (LENGTH),
            .R      (RADIX),
            .W      (IN_W),
            .INV    (0),
            .OUT_REG(step == STAGES - 1)
        ) u_bfly (
            .clk     (clk),
            .in_data (stage_in),
            .out_data(butterfly_out)
        );

        if (step < STAGES - 1) begin : g_twiddle
          tg_cdc_twiddle #(
              .P    (P),
              .L    (LENGTH),
              .R    (RADIX),
              .W    (OUT_W),
              .CROSS(0),
              .INV  (0)
          ) u_twiddle (
              .clk     (clk),
              .cyc     (2'd0),
              .in_data (butterfly_out),
              .out_data(stage_out)
          );
        end else begin : g_last
          assign stage_out = butterfly_out;
        end
      end
      assign out_data = g_stage[STAGES-1].stage_out;
    end else begin : g_inverse
      // g_stage[k] runs forward stage STAGES-1-k
      for (step = 0; step < STAGES; step = step + 1) begin : g_stage
        localparam FORWARD = STAGES - 1 - step;
        localparam RADIX = (FORWARD == STAGES - 1 && (LOG_P % 2) == 1) ? 2 : 4;
        localparam LENGTH = P >> (2 * FORWARD);
        wire [P*2*W-1:0] stage_in;
        wire [P*2*W-1:0] twiddle_out;
        wire [P*2*W-1:0] stage_out;

        if (step == 0) begin : g_first
          assign stage_in = in_data;
        end else begin : g_next
          assign stage_in = g_stage[step-1].stage_out;
        end

        if (step > 0) begin : g_twiddle
          tg_cdc_twiddle #(
              .P    (P),
              .L    (LENGTH),
              .R    (RADIX),
              .W    (W),
              .CROSS(0),
              .INV  (1)
          ) u_twiddle (
              .clk     (clk),
              .cyc     (2'd0),
              .in_data (stage_in),
              .out_data(twiddle_out)
          );
        end else begin : g_last
          assign twiddle_out = stage_in;
        end

        tg_cdc_bfly #(
            .P      (P),
            .L      (LENGTH),
            .R      (RADIX),
            .W      (W),
            .INV    (1),
            .OUT_REG(0)
        ) u_bfly (
            .clk     (clk),
            .in_data (twiddle_out),
            .out_data(stage_out)
        );
      end
      assign out_data = g_stage[STAGES-1].stage_out;
    end
  endgenerate

endmodule
