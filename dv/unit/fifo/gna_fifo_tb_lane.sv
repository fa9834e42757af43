// Random traffic and reference queue for one FIFO size

module gna_fifo_tb_lane #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4,
    parameter int unsigned Seed = 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic        [2:0] phase_i,
    output int unsigned       errors_o,
    output int unsigned       pops_o,
    output int unsigned       peak_o
);

  logic                         flush;
  logic                         push;
  logic        [     Width-1:0] wdata;
  logic                         full;
  logic                         pop;
  logic        [     Width-1:0] rdata;
  logic                         empty;
  logic        [CountWidth-1:0] count;

  logic        [     Width-1:0] expected[$];
  int unsigned                  state;

  gna_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush),
      .push_i (push),
      .wdata_i(wdata),
      .full_o (full),
      .pop_i  (pop),
      .rdata_o(rdata),
      .empty_o(empty),
      .count_o(count)
  );

  // Draw the next pseudo-random word
  function automatic int unsigned next_random(int unsigned value);
    return value * 32'd1664525 + 32'd1013904223;
  endfunction

  // Push and pop rates per phase, in percent: fill, drain, full rate, mixed, flushes
  function automatic int unsigned push_rate(logic [2:0] phase);
    case (phase)
      3'd0: return 90;
      3'd1: return 10;
      3'd2: return 100;
      3'd3: return 50;
      default: return 60;
    endcase
  endfunction

  function automatic int unsigned pop_rate(logic [2:0] phase);
    case (phase)
      3'd0: return 10;
      3'd1: return 90;
      3'd2: return 100;
      3'd3: return 50;
      default: return 40;
    endcase
  endfunction

  // Drive random requests, pushing while full only together with a pop
  always_ff @(negedge clk_i) begin
    if (!rst_ni) begin
      state <= Seed;
      push  <= 1'b0;
      pop   <= 1'b0;
      flush <= 1'b0;
      wdata <= '0;
    end else begin
      int unsigned draw;
      logic [Width-1:0] word;
      logic take;
      draw = next_random(state);
      word = '0;
      for (int unsigned i = 0; i < Width; i += 32) begin
        draw = next_random(draw);
        word = (word << 32) | Width'(draw);
      end
      state <= next_random(draw);
      take = !empty && (((draw >> 16) % 100) < pop_rate(phase_i));
      push  <= (!full || take) && (((draw >> 8) % 100) < push_rate(phase_i));
      pop   <= take;
      flush <= (phase_i == 3'd4) && (((draw >> 4) % 97) == 0);
      wdata <= word;
    end
  end

  // Compare the ports with the reference queue, then update it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expected.delete();
      errors_o <= 0;
      pops_o   <= 0;
      peak_o   <= 0;
    end else begin
      if (32'(count) != expected.size()) begin
        $display("ERROR %m: count %0d, expected %0d", count, expected.size());
        errors_o <= errors_o + 1;
      end
      if (empty != (expected.size() == 0) || full != (expected.size() == Depth)) begin
        $display("ERROR %m: empty %0b full %0b with %0d entries", empty, full, expected.size());
        errors_o <= errors_o + 1;
      end
      if (expected.size() != 0 && rdata !== expected[0]) begin
        $display("ERROR %m: head %h, expected %h", rdata, expected[0]);
        errors_o <= errors_o + 1;
      end
      if (flush) begin
        expected.delete();
      end else begin
        if (pop && expected.size() != 0) begin
          void'(expected.pop_front());
          pops_o <= pops_o + 1;
        end
        if (push && (expected.size() < Depth)) begin
          expected.push_back(wdata);
        end
      end
      if (expected.size() > peak_o) begin
        peak_o <= expected.size();
      end
    end
  end

endmodule
