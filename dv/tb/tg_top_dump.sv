// Symbol dump of the timing, equalizer, frequency and phase stages for accuracy work (+dump), and a
// trace of the acquisition loops every N cycles (+trace=N)
module tg_top_dump #(
    parameter NS = 128
) (
    input logic                      clk,
    input logic        [        3:0] seq_state,
    input logic                      tr_valid,
    input logic                      tr_lock,
    input logic signed [       41:0] tr_coherent,
    input logic        [       41:0] tr_magnitude,
    input logic        [       28:0] tr_power,
    input logic signed [       15:0] tr_freq,
    input logic signed [       23:0] tr_error,
    input logic signed [       17:0] tr_centroid_term,
    input logic                      mimo_lock,
    input logic signed [        7:0] mimo_centroid,
    input logic        [       15:0] mimo_metric,
    input logic                      src_ok,
    input logic signed [       23:0] coarse_word,
    input logic                      foe_data_valid,
    input logic signed [       23:0] foe_fine,
    input logic signed [       23:0] foe_estimate,
    input logic signed [       23:0] foe_error_avg,
    input logic        [       23:0] foe_spread_avg,
    input logic signed [       15:0] foe_angle,
    input logic                      foe_measured,
    input logic                      foe_coarse_done,
    input logic                      foe_fine_lock,
    input logic                      foe_disagree,
    input logic                      mimo_valid,
    input logic        [NS/2*24-1:0] mimo_x_data,
    input logic        [NS/2*24-1:0] mimo_y_data,
    input logic                      foe_valid,
    input logic        [NS/2*24-1:0] foe_x_data,
    input logic        [NS/2*24-1:0] foe_y_data,
    input logic                      cpr_valid,
    input logic        [NS/2*24-1:0] cpr_x_data,
    input logic        [NS/2*24-1:0] cpr_y_data,
    input logic                      tr_out_valid,
    input logic        [  NS*24-1:0] tr_out_x_data,
    input logic        [  NS*24-1:0] tr_out_y_data
);

  integer file = 0;
  integer trace_file = 0;
  integer trace_period = 0;
  longint cycle = 0;
  longint error_sum = 0;
  longint term_sum = 0;
  integer vectors = 0;
  longint angle_sum = 0;
  longint angle_square = 0;
  integer measured = 0;
  real    track_samples = 0;
  real    estimate_sum = 0;
  real    estimate_square = 0;
  real    fine_sum = 0;
  real    fine_square = 0;
  real    gap_sum = 0;
  real    gap_square = 0;

  initial begin
    if ($test$plusargs("dump")) file = $fopen("dump.txt", "w");
    if ($value$plusargs("trace=%d", trace_period) && trace_period > 0) begin
      trace_file = $fopen("trace.txt", "w");
      $fwrite(
          trace_file,
          {"# cycle state tr_lock coherent magnitude pm freq error term mimo_lock centroid metric src_ok coarse",
           " fine estimate E/256 A/256 measured angle_mean angle_rms coarse_done fine_lock disagree\n"});
    end
  end

  // Loop error and centroid term are averaged over the vectors of each trace period
  always @(posedge clk) begin
    if (trace_file != 0) begin
      if (cycle % trace_period == trace_period - 1) begin
        $fwrite(trace_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                seq_state, tr_lock, tr_coherent >>> 6, tr_magnitude >> 2, tr_power >> 12, tr_freq,
                vectors ? error_sum / vectors : 0, vectors ? term_sum / vectors : 0, mimo_lock,
                mimo_centroid, mimo_metric, src_ok, coarse_word);
        $fwrite(trace_file, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", foe_fine, foe_estimate,
                foe_error_avg >>> 8, foe_spread_avg >> 8, measured,
                measured ? angle_sum / measured : 0,
                measured ? $rtoi($sqrt(real'(angle_square) / measured)) : 0, foe_coarse_done,
                foe_fine_lock, foe_disagree);
        if (seq_state == 4'd10 && foe_coarse_done) begin
          track_samples   += 1;
          estimate_sum    += foe_estimate;
          estimate_square += real'(foe_estimate) * foe_estimate;
          fine_sum        += foe_fine;
          fine_square     += real'(foe_fine) * foe_fine;
          gap_sum         += foe_estimate - foe_fine;
          gap_square      += real'(foe_estimate - foe_fine) * (foe_estimate - foe_fine);
        end
        error_sum <= 0;
        term_sum  <= 0;
        vectors   <= 0;
        angle_sum <= 0;
        angle_square <= 0;
        measured <= 0;
      end else begin
        if (tr_valid) begin
          error_sum <= error_sum + tr_error;
          term_sum  <= term_sum + tr_centroid_term;
          vectors   <= vectors + 1;
        end
        if (foe_data_valid && foe_measured) begin
          angle_sum <= angle_sum + foe_angle;
          angle_square <= angle_square + foe_angle * foe_angle;
          measured <= measured + 1;
        end
      end
    end
  end

  // Spread of the coarse estimate, the fine term and their gap over the trace samples in TRACK
  function automatic real spread(real sum, real square, real count);
    real mean = sum / count;
    return $sqrt(square / count - mean * mean);
  endfunction

  final begin
    if (trace_file != 0 && track_samples > 1) begin
      $fwrite(trace_file, "# TRACK: %0d samples, estimate mean %0d std %0d, fine mean %0d std %0d, gap std %0d\n",
              $rtoi(track_samples), $rtoi(estimate_sum / track_samples),
              $rtoi(spread(estimate_sum, estimate_square, track_samples)),
              $rtoi(fine_sum / track_samples), $rtoi(spread(fine_sum, fine_square, track_samples)),
              $rtoi(spread(gap_sum, gap_square, track_samples)));
      $display("trace: frequency terms in TRACK over %0d samples: estimate std %0d, fine std %0d, gap std %0d (2^-24 Rs)",
               $rtoi(track_samples), $rtoi(spread(estimate_sum, estimate_square, track_samples)),
               $rtoi(spread(fine_sum, fine_square, track_samples)),
               $rtoi(spread(gap_sum, gap_square, track_samples)));
    end
    if (trace_file != 0) $fclose(trace_file);
  end

  // One line per valid vector: stage, cycle, X and Y lanes in hex with lane 0 rightmost, and for
  // the timing stage (T, NS lanes of symbol and midpoint pairs) the NCO word of that cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (file != 0) begin
      if (mimo_valid) $fwrite(file, "M %0d %h %h\n", cycle, mimo_x_data, mimo_y_data);
      if (foe_valid) $fwrite(file, "F %0d %h %h\n", cycle, foe_x_data, foe_y_data);
      if (cpr_valid) $fwrite(file, "C %0d %h %h\n", cycle, cpr_x_data, cpr_y_data);
      if (tr_out_valid) $fwrite(file, "T %0d %h %h %0d\n", cycle, tr_out_x_data, tr_out_y_data, tr_freq);
    end
  end

endmodule

bind tg_top tg_top_dump #(
    .NS(NS)
) u_tg_top_dump (
    .clk             (clk),
    .seq_state       (seq_state),
    .tr_valid        (cdc_valid),
    .tr_lock         (tr_lock),
    .tr_coherent     (u_tr.coherent),
    .tr_magnitude    (u_tr.magnitude),
    .tr_power        (u_tr.power_smooth_reg),
    .tr_freq         (u_tr.freq_reg),
    .tr_error        (u_tr.err_reg),
    .tr_centroid_term(u_tr.centroid_term_reg),
    .mimo_lock       (mimo_lock),
    .mimo_centroid   (mimo_centroid),
    .mimo_metric     (16'(u_mimo.metric_sum_reg / 3)),
    .src_ok          (src_ok),
    .coarse_word     (foe_coarse_word),
    .foe_data_valid  (u_foe.in_valid),
    .foe_fine        (u_foe.fine_reg),
    .foe_estimate    (u_foe.coarse_estimate),
    .foe_error_avg   (u_foe.error_avg_reg),
    .foe_spread_avg  (u_foe.spread_avg_reg),
    .foe_angle       (u_foe.error_angle),
    .foe_measured    (u_foe.error_measured),
    .foe_coarse_done (foe_coarse_done),
    .foe_fine_lock   (foe_fine_lock),
    .foe_disagree    (foe_disagree),
    .mimo_valid      (mimo_valid),
    .mimo_x_data     (mimo_x_data),
    .mimo_y_data     (mimo_y_data),
    .foe_valid       (foe_valid),
    .foe_x_data      (foe_x_data),
    .foe_y_data      (foe_y_data),
    .cpr_valid       (cpr_valid),
    .cpr_x_data      (cpr_x_data),
    .cpr_y_data      (cpr_y_data),
    .tr_out_valid    (tr_valid),
    .tr_out_x_data   (tr_x_data),
    .tr_out_y_data   (tr_y_data)
);
