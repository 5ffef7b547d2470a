`include "tg_defs.vh"

// Power-ratio coarse frequency estimator. The two spectrum sums of the last 2^M CD blocks are
// kept as moving sums over a ring buffer, their log2 comes from a leading-one detector and a
// 256-entry mantissa table, and kappa scales the log difference to a frequency word.
module tg_foe_coarse (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  run,
    input  wire [           3:0] avg_log2,
    input  wire [          15:0] kappa,
    input  wire                  spec_valid,
    input  wire [`TG_SPEC_W-1:0] spec_pos,
    input  wire [`TG_SPEC_W-1:0] spec_neg,
    output wire [          23:0] estimate,
    output wire                  done
);

  localparam SPEC_W = `TG_SPEC_W;
  localparam DEPTH = 64;
  localparam PTR_W = 6;
  localparam COUNT_W = 7;
  localparam MAX_LOG2 = 6;
  localparam SUM_W = SPEC_W + PTR_W;
  localparam EXP_W = 6;
  localparam LOG_W = 16;
  localparam DIFF_W = LOG_W + 1;
  localparam PROD_W = DIFF_W + 16;
  localparam FREQ_W = 24;
  localparam signed [PROD_W-1:0] EST_MAX = (1 <<< 22) - 1;
  localparam signed [PROD_W-1:0] EST_MIN = -(1 <<< 22);

  // 1024 log2(1 + (f + 0.5) / 256)
  function [9:0] log_fraction;
    input [7:0] f;
    begin
      case (f)
        8'd0: log_fraction = 10'd3;
        8'd1: log_fraction = 10'd9;
        8'd2: log_fraction = 10'd14;
        8'd3: log_fraction = 10'd20;
        8'd4: log_fraction = 10'd26;
        8'd5: log_fraction = 10'd31;
        8'd6: log_fraction = 10'd37;
        8'd7: log_fraction = 10'd43;
        8'd8: log_fraction = 10'd48;
        8'd9: log_fraction = 10'd54;
        8'd10: log_fraction = 10'd59;
        8'd11: log_fraction = 10'd65;
        8'd12: log_fraction = 10'd70;
        8'd13: log_fraction = 10'd76;
        8'd14: log_fraction = 10'd81;
        8'd15: log_fraction = 10'd87;
        8'd16: log_fraction = 10'd92;
        8'd17: log_fraction = 10'd98;
        8'd18: log_fraction = 10'd103;
        8'd19: log_fraction = 10'd108;
        8'd20: log_fraction = 10'd114;
        8'd21: log_fraction = 10'd119;
        8'd22: log_fraction = 10'd124;
        8'd23: log_fraction = 10'd130;
        8'd24: log_fraction = 10'd135;
        8'd25: log_fraction = 10'd140;
        8'd26: log_fraction = 10'd146;
        8'd27: log_fraction = 10'd151;
        8'd28: log_fraction = 10'd156;
        8'd29: log_fraction = 10'd161;
        8'd30: log_fraction = 10'd166;
        8'd31: log_fraction = 10'd171;
        8'd32: log_fraction = 10'd177;
        8'd33: log_fraction = 10'd182;
        8'd34: log_fraction = 10'd187;
        8'd35: log_fraction = 10'd192;
        8'd36: log_fraction = 10'd197;
        8'd37: log_fraction = 10'd202;
        8'd38: log_fraction = 10'd207;
        8'd39: log_fraction = 10'd212;
        8'd40: log_fraction = 10'd217;
        8'd41: log_fraction = 10'd222;
        8'd42: log_fraction = 10'd227;
        8'd43: log_fraction = 10'd232;
        8'd44: log_fraction = 10'd237;
        8'd45: log_fraction = 10'd242;
        8'd46: log_fraction = 10'd247;
        8'd47: log_fraction = 10'd251;
        8'd48: log_fraction = 10'd256;
        8'd49: log_fraction = 10'd261;
        8'd50: log_fraction = 10'd266;
        8'd51: log_fraction = 10'd271;
        8'd52: log_fraction = 10'd276;
        8'd53: log_fraction = 10'd280;
        8'd54: log_fraction = 10'd285;
        8'd55: log_fraction = 10'd290;
        8'd56: log_fraction = 10'd295;
        8'd57: log_fraction = 10'd299;
        8'd58: log_fraction = 10'd304;
        8'd59: log_fraction = 10'd309;
        8'd60: log_fraction = 10'd313;
        8'd61: log_fraction = 10'd318;
        8'd62: log_fraction = 10'd323;
        8'd63: log_fraction = 10'd327;
        8'd64: log_fraction = 10'd332;
        8'd65: log_fraction = 10'd337;
        8'd66: log_fraction = 10'd341;
        8'd67: log_fraction = 10'd346;
        8'd68: log_fraction = 10'd350;
        8'd69: log_fraction = 10'd355;
        8'd70: log_fraction = 10'd359;
        8'd71: log_fraction = 10'd364;
        8'd72: log_fraction = 10'd368;
        8'd73: log_fraction = 10'd373;
        8'd74: log_fraction = 10'd377;
        8'd75: log_fraction = 10'd382;
        8'd76: log_fraction = 10'd386;
        8'd77: log_fraction = 10'd391;
        8'd78: log_fraction = 10'd395;
        8'd79: log_fraction = 10'd400;
        8'd80: log_fraction = 10'd404;
        8'd81: log_fraction = 10'd408;
        8'd82: log_fraction = 10'd413;
        8'd83: log_fraction = 10'd417;
        8'd84: log_fraction = 10'd421;
        8'd85: log_fraction = 10'd426;
        8'd86: log_fraction = 10'd430;
        8'd87: log_fraction = 10'd434;
        8'd88: log_fraction = 10'd439;
        8'd89: log_fraction = 10'd443;
        8'd90: log_fraction = 10'd447;
        8'd91: log_fraction = 10'd451;
        8'd92: log_fraction = 10'd456;
        8'd93: log_fraction = 10'd460;
        8'd94: log_fraction = 10'd464;
        8'd95: log_fraction = 10'd468;
        8'd96: log_fraction = 10'd473;
        8'd97: log_fraction = 10'd477;
        8'd98: log_fraction = 10'd481;
        8'd99: log_fraction = 10'd485;
        8'd100: log_fraction = 10'd489;
        8'd101: log_fraction = 10'd493;
        8'd102: log_fraction = 10'd497;
        8'd103: log_fraction = 10'd502;
        8'd104: log_fraction = 10'd506;
        8'd105: log_fraction = 10'd510;
        8'd106: log_fraction = 10'd514;
        8'd107: log_fraction = 10'd518;
        8'd108: log_fraction = 10'd522;
        8'd109: log_fraction = 10'd526;
        8'd110: log_fraction = 10'd530;
        8'd111: log_fraction = 10'd534;
        8'd112: log_fraction = 10'd538;
        8'd113: log_fraction = 10'd542;
        8'd114: log_fraction = 10'd546;
        8'd115: log_fraction = 10'd550;
        8'd116: log_fraction = 10'd554;
        8'd117: log_fraction = 10'd558;
        8'd118: log_fraction = 10'd562;
        8'd119: log_fraction = 10'd566;
        8'd120: log_fraction = 10'd570;
        8'd121: log_fraction = 10'd574;
        8'd122: log_fraction = 10'd578;
        8'd123: log_fraction = 10'd582;
        8'd124: log_fraction = 10'd585;
        8'd125: log_fraction = 10'd589;
        8'd126: log_fraction = 10'd593;
        8'd127: log_fraction = 10'd597;
        8'd128: log_fraction = 10'd601;
        8'd129: log_fraction = 10'd605;
        8'd130: log_fraction = 10'd609;
        8'd131: log_fraction = 10'd612;
        8'd132: log_fraction = 10'd616;
        8'd133: log_fraction = 10'd620;
        8'd134: log_fraction = 10'd624;
        8'd135: log_fraction = 10'd628;
        8'd136: log_fraction = 10'd631;
        8'd137: log_fraction = 10'd635;
        8'd138: log_fraction = 10'd639;
        8'd139: log_fraction = 10'd643;
        8'd140: log_fraction = 10'd646;
        8'd141: log_fraction = 10'd650;
        8'd142: log_fraction = 10'd654;
        8'd143: log_fraction = 10'd657;
        8'd144: log_fraction = 10'd661;
        8'd145: log_fraction = 10'd665;
        8'd146: log_fraction = 10'd669;
        8'd147: log_fraction = 10'd672;
        8'd148: log_fraction = 10'd676;
        8'd149: log_fraction = 10'd679;
        8'd150: log_fraction = 10'd683;
        8'd151: log_fraction = 10'd687;
        8'd152: log_fraction = 10'd690;
        8'd153: log_fraction = 10'd694;
        8'd154: log_fraction = 10'd698;
        8'd155: log_fraction = 10'd701;
        8'd156: log_fraction = 10'd705;
        8'd157: log_fraction = 10'd708;
        8'd158: log_fraction = 10'd712;
        8'd159: log_fraction = 10'd715;
        8'd160: log_fraction = 10'd719;
        8'd161: log_fraction = 10'd723;
        8'd162: log_fraction = 10'd726;
        8'd163: log_fraction = 10'd730;
        8'd164: log_fraction = 10'd733;
        8'd165: log_fraction = 10'd737;
        8'd166: log_fraction = 10'd740;
        8'd167: log_fraction = 10'd744;
        8'd168: log_fraction = 10'd747;
        8'd169: log_fraction = 10'd751;
        8'd170: log_fraction = 10'd754;
        8'd171: log_fraction = 10'd758;
        8'd172: log_fraction = 10'd761;
        8'd173: log_fraction = 10'd764;
        8'd174: log_fraction = 10'd768;
        8'd175: log_fraction = 10'd771;
        8'd176: log_fraction = 10'd775;
        8'd177: log_fraction = 10'd778;
        8'd178: log_fraction = 10'd782;
        8'd179: log_fraction = 10'd785;
        8'd180: log_fraction = 10'd788;
        8'd181: log_fraction = 10'd792;
        8'd182: log_fraction = 10'd795;
        8'd183: log_fraction = 10'd798;
        8'd184: log_fraction = 10'd802;
        8'd185: log_fraction = 10'd805;
        8'd186: log_fraction = 10'd808;
        8'd187: log_fraction = 10'd812;
        8'd188: log_fraction = 10'd815;
        8'd189: log_fraction = 10'd818;
        8'd190: log_fraction = 10'd822;
        8'd191: log_fraction = 10'd825;
        8'd192: log_fraction = 10'd828;
        8'd193: log_fraction = 10'd832;
        8'd194: log_fraction = 10'd835;
        8'd195: log_fraction = 10'd838;
        8'd196: log_fraction = 10'd841;
        8'd197: log_fraction = 10'd845;
        8'd198: log_fraction = 10'd848;
        8'd199: log_fraction = 10'd851;
        8'd200: log_fraction = 10'd854;
        8'd201: log_fraction = 10'd858;
        8'd202: log_fraction = 10'd861;
        8'd203: log_fraction = 10'd864;
        8'd204: log_fraction = 10'd867;
        8'd205: log_fraction = 10'd871;
        8'd206: log_fraction = 10'd874;
        8'd207: log_fraction = 10'd877;
        8'd208: log_fraction = 10'd880;
        8'd209: log_fraction = 10'd883;
        8'd210: log_fraction = 10'd887;
        8'd211: log_fraction = 10'd890;
        8'd212: log_fraction = 10'd893;
        8'd213: log_fraction = 10'd896;
        8'd214: log_fraction = 10'd899;
        8'd215: log_fraction = 10'd902;
        8'd216: log_fraction = 10'd905;
        8'd217: log_fraction = 10'd909;
        8'd218: log_fraction = 10'd912;
        8'd219: log_fraction = 10'd915;
        8'd220: log_fraction = 10'd918;
        8'd221: log_fraction = 10'd921;
        8'd222: log_fraction = 10'd924;
        8'd223: log_fraction = 10'd927;
        8'd224: log_fraction = 10'd930;
        8'd225: log_fraction = 10'd933;
        8'd226: log_fraction = 10'd936;
        8'd227: log_fraction = 10'd939;
        8'd228: log_fraction = 10'd942;
        8'd229: log_fraction = 10'd945;
        8'd230: log_fraction = 10'd949;
        8'd231: log_fraction = 10'd952;
        8'd232: log_fraction = 10'd955;
        8'd233: log_fraction = 10'd958;
        8'd234: log_fraction = 10'd961;
        8'd235: log_fraction = 10'd964;
        8'd236: log_fraction = 10'd967;
        8'd237: log_fraction = 10'd970;
        8'd238: log_fraction = 10'd973;
        8'd239: log_fraction = 10'd976;
        8'd240: log_fraction = 10'd979;
        8'd241: log_fraction = 10'd982;
        8'd242: log_fraction = 10'd985;
        8'd243: log_fraction = 10'd987;
        8'd244: log_fraction = 10'd990;
        8'd245: log_fraction = 10'd993;
        8'd246: log_fraction = 10'd996;
        8'd247: log_fraction = 10'd999;
        8'd248: log_fraction = 10'd1002;
        8'd249: log_fraction = 10'd1005;
        8'd250: log_fraction = 10'd1008;
        8'd251: log_fraction = 10'd1011;
        8'd252: log_fraction = 10'd1014;
        8'd253: log_fraction = 10'd1017;
        8'd254: log_fraction = 10'd1020;
        8'd255: log_fraction = 10'd1023;
        default: log_fraction = 10'd0;
      endcase
    end
  endfunction

  // The window length comes from a unit input, so it is registered before it reaches the ring
  // pointer and the 38-bit sums. It may only change while run is low, so the extra cycle is never
  // seen.
  wire [         2:0] avg_shift = (avg_log2 > MAX_LOG2) ? MAX_LOG2[2:0] : avg_log2[2:0];
  reg  [ COUNT_W-1:0] avg_blocks_reg;

  always @(posedge clk) begin
    avg_blocks_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1} << avg_shift;
  end

  // capture and ring read
  reg                 new_valid_reg;
  reg  [  SPEC_W-1:0] new_pos_reg;
  reg  [  SPEC_W-1:0] new_neg_reg;
  reg  [   PTR_W-1:0] wr_ptr_reg;
  reg  [ COUNT_W-1:0] count_reg;
  wire [2*SPEC_W-1:0] old_entry;
  wire [   PTR_W-1:0] rd_ptr = wr_ptr_reg - avg_blocks_reg[PTR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      new_valid_reg <= 1'b0;
    end else begin
      new_valid_reg <= spec_valid;
    end
  end

  always @(posedge clk) begin
    if (spec_valid) begin
      new_pos_reg <= spec_pos;
      new_neg_reg <= spec_neg;
    end
  end

  tg_ram_1r1w #(
      .WIDTH(2 * SPEC_W),
      .DEPTH(DEPTH)
  ) u_history (
      .clk    (clk),
      .wr_en  (new_valid_reg),
      .wr_addr(wr_ptr_reg),
      .wr_data({new_neg_reg, new_pos_reg}),
      .rd_en  (spec_valid),
      .rd_addr(rd_ptr),
      .rd_data(old_entry)
  );

  // moving sums
  reg  [  SUM_W-1:0] sum_pos_reg;
  reg  [  SUM_W-1:0] sum_neg_reg;
  reg                sum_valid_reg;
  wire               window_full = (count_reg >= avg_blocks_reg);
  wire [ SPEC_W-1:0] old_pos = window_full ? old_entry[SPEC_W-1:0] : {SPEC_W{1'b0}};
  wire [ SPEC_W-1:0] old_neg = window_full ? old_entry[2*SPEC_W-1:SPEC_W] : {SPEC_W{1'b0}};
  wire [COUNT_W-1:0] count_next = (count_reg == DEPTH[COUNT_W-1:0]) ? count_reg : count_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      sum_pos_reg   <= {SUM_W{1'b0}};
      sum_neg_reg   <= {SUM_W{1'b0}};
      sum_valid_reg <= 1'b0;
      wr_ptr_reg    <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      sum_valid_reg <= new_valid_reg && (count_next >= avg_blocks_reg);
      if (new_valid_reg) begin
        sum_pos_reg <= sum_pos_reg + {{PTR_W{1'b0}}, new_pos_reg} - {{PTR_W{1'b0}}, old_pos};
        sum_neg_reg <= sum_neg_reg + {{PTR_W{1'b0}}, new_neg_reg} - {{PTR_W{1'b0}}, old_neg};
        wr_ptr_reg  <= wr_ptr_reg + 1'b1;
        count_reg   <= count_next;
      end
    end
  end

  // leading one and mantissa
  function [EXP_W+8-1:0] normalize;
    input [SUM_W-1:0] value;
    integer i;
    reg [EXP_W-1:0] lead;
    // Only the eight bits below the leading one are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SUM_W+7:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      lead = {EXP_W{1'b0}};
      for (i = 0; i < SUM_W; i = i + 1) begin
        if (value[i]) begin
          lead = i[EXP_W-1:0];
        end
      end
      shifted   = {value, 8'd0} >> lead;
      normalize = {lead, shifted[7:0]};
    end
  endfunction

  reg        [ EXP_W+7:0] norm_pos_reg;
  reg        [ EXP_W+7:0] norm_neg_reg;
  reg                     zero_pos_reg;
  reg                     zero_neg_reg;
  reg        [ LOG_W-1:0] log_pos_reg;
  reg        [ LOG_W-1:0] log_neg_reg;
  reg signed [DIFF_W-1:0] diff_reg;
  reg signed [      15:0] kappa_reg;
  reg signed [PROD_W-1:0] product_reg;
  reg signed [PROD_W-1:0] product_late_reg;
  reg        [FREQ_W-1:0] estimate_reg;
  reg        [       4:0] stage_valid_reg;
  reg                     done_reg;

  always @(posedge clk) begin
    norm_pos_reg <= normalize(sum_pos_reg);
    norm_neg_reg <= normalize(sum_neg_reg);
    zero_pos_reg <= (sum_pos_reg == {SUM_W{1'b0}});
    zero_neg_reg <= (sum_neg_reg == {SUM_W{1'b0}});
  end

  // log2 with 10 fractional bits
  always @(posedge clk) begin
    log_pos_reg <= zero_pos_reg ? {LOG_W{1'b0}} : {norm_pos_reg[EXP_W+7:8], log_fraction(
        norm_pos_reg[7:0]
    )};
    log_neg_reg <= zero_neg_reg ? {LOG_W{1'b0}} : {norm_neg_reg[EXP_W+7:8], log_fraction(
        norm_neg_reg[7:0]
    )};
  end

  always @(posedge clk) begin
    diff_reg  <= $signed({1'b0, log_pos_reg}) - $signed({1'b0, log_neg_reg});
    kappa_reg <= kappa;
  end

  // kappa product, two stages
  wire signed [PROD_W-1:0] product_round = product_late_reg + 4;
  wire signed [PROD_W-1:0] product_scaled = product_round >>> 3;

  always @(posedge clk) begin
    product_reg      <= diff_reg * kappa_reg;
    product_late_reg <= product_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      stage_valid_reg <= 5'd0;
      done_reg        <= 1'b0;
      estimate_reg    <= {FREQ_W{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[3:0], sum_valid_reg};
      if (stage_valid_reg[4]) begin
        done_reg <= 1'b1;
        if (product_scaled > EST_MAX) begin
          estimate_reg <= EST_MAX[FREQ_W-1:0];
        end else if (product_scaled < EST_MIN) begin
          estimate_reg <= EST_MIN[FREQ_W-1:0];
        end else begin
          estimate_reg <= product_scaled[FREQ_W-1:0];
        end
      end
    end
  end

  assign estimate = estimate_reg;
  assign done     = done_reg;

endmodule
