// Memory manager testbench definitions

package gna_mem_tb_pkg;
  import gna_pkg::*;

  localparam int unsigned LineWidth = AddrWidth - 6;

  typedef logic [LineWidth-1:0] line_t;

  // Address map: bits 38:36 select the client region, bit 30 the error region
  localparam int unsigned RegionLsb = 30;
  localparam int unsigned ErrorBit = 24;

  function automatic logic [31:0] mix(logic [63:0] value);
    logic [63:0] h;
    h = value ^ 64'h9E37_79B9_7F4A_7C15;
    h = (h ^ (h >> 29)) * 64'hBF58_476D_1CE4_E5B9;
    h = (h ^ (h >> 32)) * 64'h94D0_49BB_1331_11EB;
    return h[63:32] ^ h[31:0];
  endfunction

  function automatic int unsigned region_of(line_t line);
    return int'(line[RegionLsb+2:RegionLsb]);
  endfunction

  function automatic line_t region_base(int unsigned region);
    line_t line;
    line = '0;
    line[RegionLsb+2:RegionLsb] = 3'(region);
    return line;
  endfunction

  // Read data and response as a function of the beat address
  function automatic beat_t read_data(line_t line);
    beat_t data;
    for (int w = 0; w < BeatWidth / 32; w++) begin
      data[32*w+:32] = mix({line, 4'(w), 26'h155});
    end
    return data;
  endfunction

  function automatic logic [1:0] read_resp(line_t line);
    logic [31:0] h;
    h = mix({line, 30'h2AB});
    if (!line[ErrorBit]) begin
      return (h[7:0] == 8'h5) ? AxiRespExOkay : AxiRespOkay;
    end
    case (h[3:0])
      4'h0: return AxiRespSlvErr;
      4'h1: return AxiRespDecErr;
      4'h2: return AxiRespExOkay;
      default: return AxiRespOkay;
    endcase
  endfunction

  // Write data, strobes and response as a function of the address
  function automatic beat_t write_data(line_t line);
    beat_t data;
    for (int w = 0; w < BeatWidth / 32; w++) begin
      data[32*w+:32] = mix({line, 4'(w), 26'h3C3});
    end
    return data;
  endfunction

  function automatic strb_t write_strb(line_t line);
    logic [31:0] h;
    h = mix({line, 30'h1F0});
    if (h[1:0] != 2'b00) begin
      return '1;
    end
    return {mix({line, 30'h1F1}), h};
  endfunction

  function automatic logic [WrMarkWidth-1:0] write_mark(line_t line);
    return WrMarkWidth'(mix({line, 30'h1F2}));
  endfunction

  function automatic logic [1:0] write_resp(line_t line);
    logic [31:0] h;
    h = mix({line, 30'h0E7});
    if (!line[ErrorBit]) begin
      return AxiRespOkay;
    end
    case (h[2:0])
      3'h0: return AxiRespSlvErr;
      3'h1: return AxiRespDecErr;
      3'h2: return AxiRespExOkay;
      default: return AxiRespOkay;
    endcase
  endfunction

  function automatic beat_t strobe_mask(strb_t strb);
    beat_t mask;
    for (int b = 0; b < BeatBytes; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

endpackage
