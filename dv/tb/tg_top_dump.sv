// Symbol dump of the equalizer, frequency and phase stages for accuracy work (+dump)
module tg_top_dump #(
    parameter NS = 128
) (
    input logic               clk,
    input logic               mimo_valid,
    input logic [NS/2*24-1:0] mimo_x_data,
    input logic [NS/2*24-1:0] mimo_y_data,
    input logic               foe_valid,
    input logic [NS/2*24-1:0] foe_x_data,
    input logic [NS/2*24-1:0] foe_y_data,
    input logic               cpr_valid,
    input logic [NS/2*24-1:0] cpr_x_data,
    input logic [NS/2*24-1:0] cpr_y_data
);

  integer file = 0;
  longint cycle = 0;

  initial begin
    if ($test$plusargs("dump")) file = $fopen("dump.txt", "w");
  end

  // One line per valid vector: stage, cycle, X and Y lanes in hex with lane 0 rightmost
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (file != 0) begin
      if (mimo_valid) $fwrite(file, "M %0d %h %h\n", cycle, mimo_x_data, mimo_y_data);
      if (foe_valid) $fwrite(file, "F %0d %h %h\n", cycle, foe_x_data, foe_y_data);
      if (cpr_valid) $fwrite(file, "C %0d %h %h\n", cycle, cpr_x_data, cpr_y_data);
    end
  end

endmodule

bind tg_top tg_top_dump #(
    .NS(NS)
) u_tg_top_dump (
    .clk        (clk),
    .mimo_valid (mimo_valid),
    .mimo_x_data(mimo_x_data),
    .mimo_y_data(mimo_y_data),
    .foe_valid  (foe_valid),
    .foe_x_data (foe_x_data),
    .foe_y_data (foe_y_data),
    .cpr_valid  (cpr_valid),
    .cpr_x_data (cpr_x_data),
    .cpr_y_data (cpr_y_data)
);
