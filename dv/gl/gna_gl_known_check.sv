// Known control outputs after reset

module gna_gl_known_check (
    input logic clk_i,
    input logic rst_ni,
    input logic irq_i,
    input logic pready_i,
    input logic pslverr_i,
    input logic arvalid_i,
    input logic rready_i,
    input logic awvalid_i,
    input logic wvalid_i,
    input logic bready_i
);

  import gna_tb_pkg::tb_error;

  localparam int unsigned NumOutputs = 8;
  localparam string OutputNames[NumOutputs] = '{
      "irq_o",
      "pready_o",
      "pslverr_o",
      "m_axi_arvalid_o",
      "m_axi_rready_o",
      "m_axi_awvalid_o",
      "m_axi_wvalid_o",
      "m_axi_bready_o"
  };

  logic            [NumOutputs-1:0] outputs;
  logic            [NumOutputs-1:0] outputs_at_start;
  bit                               start_seen;
  bit                               reset_seen;
  longint unsigned                  cycles_checked;
  longint unsigned                  cycles_unknown;

  assign outputs = {irq_i, pready_i, pslverr_i, arvalid_i, rready_i, awvalid_i, wvalid_i, bready_i};

  initial begin
    start_seen = 1'b0;
    reset_seen = 1'b0;
    cycles_checked = 0;
    cycles_unknown = 0;
  end

  // Keep the outputs from before reset is first asserted, to show the start from X
  always @(negedge rst_ni) begin
    if (!start_seen) outputs_at_start = $sampled(outputs);
    start_seen = 1'b1;
  end

  // Arm at the first clock edge in reset
  always @(posedge clk_i) begin
    if (rst_ni === 1'b0) reset_seen = 1'b1;
  end

  // Check in the middle of each cycle out of reset, when the outputs have settled
  always @(negedge clk_i) begin
    if (reset_seen && rst_ni !== 1'b0) begin
      cycles_checked++;
      if (rst_ni !== 1'b1) begin
        cycles_unknown++;
        tb_error($sformatf("gate level: rst_ni is %b at %0t", rst_ni, $time));
      end else if ($isunknown(outputs)) begin
        cycles_unknown++;
        for (int unsigned i = 0; i < NumOutputs; i++) begin
          if ($isunknown(outputs[NumOutputs-1-i])) begin
            tb_error($sformatf(
                     "gate level: %s is %b after reset at %0t",
                     OutputNames[i],
                     outputs[NumOutputs-1-i],
                     $time
                     ));
          end
        end
      end
    end
  end

  // Report the start state and the coverage of the check, which the make target reads
  final begin
    int unsigned unknown_at_start;
    unknown_at_start = 0;
    for (int unsigned i = 0; i < NumOutputs; i++) begin
      if ($isunknown(outputs_at_start[i])) unknown_at_start++;
    end
    $display("GL start: %0d of %0d control outputs unknown before reset is first asserted",
             unknown_at_start, NumOutputs);
    $display("GL known outputs: %0d cycles checked after reset, %0d with an unknown output",
             cycles_checked, cycles_unknown);
  end

endmodule
