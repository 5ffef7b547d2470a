`include "tg_defs.vh"

// Base-2 logarithm with 8 fractional bits from a leading-one detector and a 256-entry table.
// Two register stages. Zero is taken as one, so its result is 0.
module tg_demap_log2 #(
    parameter IN_W = 48
) (
    input  wire            clk,
    input  wire [IN_W-1:0] value,
    output wire [    13:0] log_value
);

  localparam POS_W = 6;

  // Leading one and the eight bits below it
  reg [POS_W-1:0] position;
  reg [IN_W+7:0] padded;
  reg [7:0] fraction;
  integer index;

  always @* begin
    position = {POS_W{1'b0}};
    for (index = 0; index < IN_W; index = index + 1) begin
      if (value[index]) begin
        position = index[POS_W-1:0];
      end
    end
    padded   = {value, 8'd0};
    fraction = padded[position+:8];
  end

  reg [POS_W-1:0] position_reg;
  reg [7:0] fraction_reg;

  always @(posedge clk) begin
    position_reg <= position;
    fraction_reg <= fraction;
  end

  // round(256 * log2(1 + f / 256))
  reg [7:0] table_value;

  always @* begin
    case (fraction_reg)
      8'd0: table_value = 8'd0;
      8'd1: table_value = 8'd1;
      8'd2: table_value = 8'd3;
      8'd3: table_value = 8'd4;
      8'd4: table_value = 8'd6;
      8'd5: table_value = 8'd7;
      8'd6: table_value = 8'd9;
      8'd7: table_value = 8'd10;
      8'd8: table_value = 8'd11;
      8'd9: table_value = 8'd13;
      8'd10: table_value = 8'd14;
      8'd11: table_value = 8'd16;
      8'd12: table_value = 8'd17;
      8'd13: table_value = 8'd18;
      8'd14: table_value = 8'd20;
      8'd15: table_value = 8'd21;
      8'd16: table_value = 8'd22;
      8'd17: table_value = 8'd24;
      8'd18: table_value = 8'd25;
      8'd19: table_value = 8'd26;
      8'd20: table_value = 8'd28;
      8'd21: table_value = 8'd29;
      8'd22: table_value = 8'd30;
      8'd23: table_value = 8'd32;
      8'd24: table_value = 8'd33;
      8'd25: table_value = 8'd34;
      8'd26: table_value = 8'd36;
      8'd27: table_value = 8'd37;
      8'd28: table_value = 8'd38;
      8'd29: table_value = 8'd40;
      8'd30: table_value = 8'd41;
      8'd31: table_value = 8'd42;
      8'd32: table_value = 8'd44;
      8'd33: table_value = 8'd45;
      8'd34: table_value = 8'd46;
      8'd35: table_value = 8'd47;
      8'd36: table_value = 8'd49;
      8'd37: table_value = 8'd50;
      8'd38: table_value = 8'd51;
      8'd39: table_value = 8'd52;
      8'd40: table_value = 8'd54;
      8'd41: table_value = 8'd55;
      8'd42: table_value = 8'd56;
      8'd43: table_value = 8'd57;
      8'd44: table_value = 8'd59;
      8'd45: table_value = 8'd60;
      8'd46: table_value = 8'd61;
      8'd47: table_value = 8'd62;
      8'd48: table_value = 8'd63;
      8'd49: table_value = 8'd65;
      8'd50: table_value = 8'd66;
      8'd51: table_value = 8'd67;
      8'd52: table_value = 8'd68;
      8'd53: table_value = 8'd69;
      8'd54: table_value = 8'd71;
      8'd55: table_value = 8'd72;
      8'd56: table_value = 8'd73;
      8'd57: table_value = 8'd74;
      8'd58: table_value = 8'd75;
      8'd59: table_value = 8'd77;
      8'd60: table_value = 8'd78;
      8'd61: table_value = 8'd79;
      8'd62: table_value = 8'd80;
      8'd63: table_value = 8'd81;
      8'd64: table_value = 8'd82;
      8'd65: table_value = 8'd84;
      8'd66: table_value = 8'd85;
      8'd67: table_value = 8'd86;
      8'd68: table_value = 8'd87;
      8'd69: table_value = 8'd88;
      8'd70: table_value = 8'd89;
      8'd71: table_value = 8'd90;
      8'd72: table_value = 8'd92;
      8'd73: table_value = 8'd93;
      8'd74: table_value = 8'd94;
      8'd75: table_value = 8'd95;
      8'd76: table_value = 8'd96;
      8'd77: table_value = 8'd97;
      8'd78: table_value = 8'd98;
      8'd79: table_value = 8'd99;
      8'd80: table_value = 8'd100;
      8'd81: table_value = 8'd102;
      8'd82: table_value = 8'd103;
      8'd83: table_value = 8'd104;
      8'd84: table_value = 8'd105;
      8'd85: table_value = 8'd106;
      8'd86: table_value = 8'd107;
      8'd87: table_value = 8'd108;
      8'd88: table_value = 8'd109;
      8'd89: table_value = 8'd110;
      8'd90: table_value = 8'd111;
      8'd91: table_value = 8'd112;
      8'd92: table_value = 8'd113;
      8'd93: table_value = 8'd114;
      8'd94: table_value = 8'd116;
      8'd95: table_value = 8'd117;
      8'd96: table_value = 8'd118;
      8'd97: table_value = 8'd119;
      8'd98: table_value = 8'd120;
      8'd99: table_value = 8'd121;
      8'd100: table_value = 8'd122;
      8'd101: table_value = 8'd123;
      8'd102: table_value = 8'd124;
      8'd103: table_value = 8'd125;
      8'd104: table_value = 8'd126;
      8'd105: table_value = 8'd127;
      8'd106: table_value = 8'd128;
      8'd107: table_value = 8'd129;
      8'd108: table_value = 8'd130;
      8'd109: table_value = 8'd131;
      8'd110: table_value = 8'd132;
      8'd111: table_value = 8'd133;
      8'd112: table_value = 8'd134;
      8'd113: table_value = 8'd135;
      8'd114: table_value = 8'd136;
      8'd115: table_value = 8'd137;
      8'd116: table_value = 8'd138;
      8'd117: table_value = 8'd139;
      8'd118: table_value = 8'd140;
      8'd119: table_value = 8'd141;
      8'd120: table_value = 8'd142;
      8'd121: table_value = 8'd143;
      8'd122: table_value = 8'd144;
      8'd123: table_value = 8'd145;
      8'd124: table_value = 8'd146;
      8'd125: table_value = 8'd147;
      8'd126: table_value = 8'd148;
      8'd127: table_value = 8'd149;
      8'd128: table_value = 8'd150;
      8'd129: table_value = 8'd151;
      8'd130: table_value = 8'd152;
      8'd131: table_value = 8'd153;
      8'd132: table_value = 8'd154;
      8'd133: table_value = 8'd155;
      8'd134: table_value = 8'd155;
      8'd135: table_value = 8'd156;
      8'd136: table_value = 8'd157;
      8'd137: table_value = 8'd158;
      8'd138: table_value = 8'd159;
      8'd139: table_value = 8'd160;
      8'd140: table_value = 8'd161;
      8'd141: table_value = 8'd162;
      8'd142: table_value = 8'd163;
      8'd143: table_value = 8'd164;
      8'd144: table_value = 8'd165;
      8'd145: table_value = 8'd166;
      8'd146: table_value = 8'd167;
      8'd147: table_value = 8'd168;
      8'd148: table_value = 8'd169;
      8'd149: table_value = 8'd169;
      8'd150: table_value = 8'd170;
      8'd151: table_value = 8'd171;
      8'd152: table_value = 8'd172;
      8'd153: table_value = 8'd173;
      8'd154: table_value = 8'd174;
      8'd155: table_value = 8'd175;
      8'd156: table_value = 8'd176;
      8'd157: table_value = 8'd177;
      8'd158: table_value = 8'd178;
      8'd159: table_value = 8'd178;
      8'd160: table_value = 8'd179;
      8'd161: table_value = 8'd180;
      8'd162: table_value = 8'd181;
      8'd163: table_value = 8'd182;
      8'd164: table_value = 8'd183;
      8'd165: table_value = 8'd184;
      8'd166: table_value = 8'd185;
      8'd167: table_value = 8'd185;
      8'd168: table_value = 8'd186;
      8'd169: table_value = 8'd187;
      8'd170: table_value = 8'd188;
      8'd171: table_value = 8'd189;
      8'd172: table_value = 8'd190;
      8'd173: table_value = 8'd191;
      8'd174: table_value = 8'd192;
      8'd175: table_value = 8'd192;
      8'd176: table_value = 8'd193;
      8'd177: table_value = 8'd194;
      8'd178: table_value = 8'd195;
      8'd179: table_value = 8'd196;
      8'd180: table_value = 8'd197;
      8'd181: table_value = 8'd198;
      8'd182: table_value = 8'd198;
      8'd183: table_value = 8'd199;
      8'd184: table_value = 8'd200;
      8'd185: table_value = 8'd201;
      8'd186: table_value = 8'd202;
      8'd187: table_value = 8'd203;
      8'd188: table_value = 8'd203;
      8'd189: table_value = 8'd204;
      8'd190: table_value = 8'd205;
      8'd191: table_value = 8'd206;
      8'd192: table_value = 8'd207;
      8'd193: table_value = 8'd208;
      8'd194: table_value = 8'd208;
      8'd195: table_value = 8'd209;
      8'd196: table_value = 8'd210;
      8'd197: table_value = 8'd211;
      8'd198: table_value = 8'd212;
      8'd199: table_value = 8'd212;
      8'd200: table_value = 8'd213;
      8'd201: table_value = 8'd214;
      8'd202: table_value = 8'd215;
      8'd203: table_value = 8'd216;
      8'd204: table_value = 8'd216;
      8'd205: table_value = 8'd217;
      8'd206: table_value = 8'd218;
      8'd207: table_value = 8'd219;
      8'd208: table_value = 8'd220;
      8'd209: table_value = 8'd220;
      8'd210: table_value = 8'd221;
      8'd211: table_value = 8'd222;
      8'd212: table_value = 8'd223;
      8'd213: table_value = 8'd224;
      8'd214: table_value = 8'd224;
      8'd215: table_value = 8'd225;
      8'd216: table_value = 8'd226;
      8'd217: table_value = 8'd227;
      8'd218: table_value = 8'd228;
      8'd219: table_value = 8'd228;
      8'd220: table_value = 8'd229;
      8'd221: table_value = 8'd230;
      8'd222: table_value = 8'd231;
      8'd223: table_value = 8'd231;
      8'd224: table_value = 8'd232;
      8'd225: table_value = 8'd233;
      8'd226: table_value = 8'd234;
      8'd227: table_value = 8'd234;
      8'd228: table_value = 8'd235;
      8'd229: table_value = 8'd236;
      8'd230: table_value = 8'd237;
      8'd231: table_value = 8'd238;
      8'd232: table_value = 8'd238;
      8'd233: table_value = 8'd239;
      8'd234: table_value = 8'd240;
      8'd235: table_value = 8'd241;
      8'd236: table_value = 8'd241;
      8'd237: table_value = 8'd242;
      8'd238: table_value = 8'd243;
      8'd239: table_value = 8'd244;
      8'd240: table_value = 8'd244;
      8'd241: table_value = 8'd245;
      8'd242: table_value = 8'd246;
      8'd243: table_value = 8'd247;
      8'd244: table_value = 8'd247;
      8'd245: table_value = 8'd248;
      8'd246: table_value = 8'd249;
      8'd247: table_value = 8'd249;
      8'd248: table_value = 8'd250;
      8'd249: table_value = 8'd251;
      8'd250: table_value = 8'd252;
      8'd251: table_value = 8'd252;
      8'd252: table_value = 8'd253;
      8'd253: table_value = 8'd254;
      8'd254: table_value = 8'd255;
      8'd255: table_value = 8'd255;
      default: table_value = 8'd0;
    endcase
  end

  reg [13:0] log_reg;

  always @(posedge clk) begin
    log_reg <= {position_reg, table_value};
  end

  assign log_value = log_reg;

endmodule
