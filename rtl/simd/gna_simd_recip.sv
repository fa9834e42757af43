// Mean reciprocal table

module gna_simd_recip
  import gna_pkg::*;
#(
    localparam int unsigned RecipWidth = 17
) (
    input  logic [DegreeWidth-1:0] degree_i,
    output logic [ RecipWidth-1:0] recip_o
);

  // Look up floor((131072 + m) / (2 m)) for m = max(n, 1)
  always_comb begin
    unique case (degree_i)
      6'd0, 6'd1: recip_o = 17'd65536;
      6'd2: recip_o = 17'd32768;
      6'd3: recip_o = 17'd21845;
      6'd4: recip_o = 17'd16384;
      6'd5: recip_o = 17'd13107;
      6'd6: recip_o = 17'd10923;
      6'd7: recip_o = 17'd9362;
      6'd8: recip_o = 17'd8192;
      6'd9: recip_o = 17'd7282;
      6'd10: recip_o = 17'd6554;
      6'd11: recip_o = 17'd5958;
      6'd12: recip_o = 17'd5461;
      6'd13: recip_o = 17'd5041;
      6'd14: recip_o = 17'd4681;
      6'd15: recip_o = 17'd4369;
      6'd16: recip_o = 17'd4096;
      6'd17: recip_o = 17'd3855;
      6'd18: recip_o = 17'd3641;
      6'd19: recip_o = 17'd3449;
      6'd20: recip_o = 17'd3277;
      6'd21: recip_o = 17'd3121;
      6'd22: recip_o = 17'd2979;
      6'd23: recip_o = 17'd2849;
      6'd24: recip_o = 17'd2731;
      6'd25: recip_o = 17'd2621;
      6'd26: recip_o = 17'd2521;
      6'd27: recip_o = 17'd2427;
      6'd28: recip_o = 17'd2341;
      6'd29: recip_o = 17'd2260;
      6'd30: recip_o = 17'd2185;
      6'd31: recip_o = 17'd2114;
      // Degrees above the sample limit never occur
      default: recip_o = 17'd2048;
    endcase
  end

endmodule
