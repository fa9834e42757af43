// Registered copy of the pass control

module gna_ctrl_pipe
  import gna_pkg::*;
#(
    parameter int unsigned Stages = 1
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      pass_start_i,
    input  logic      stop_i,
    input  pass_cfg_t cfg_i,
    output logic      pass_start_o,
    output logic      stop_o,
    output pass_cfg_t cfg_o
);

  logic      [Stages-1:0] pass_start_q;
  logic      [Stages-1:0] stop_q;
  pass_cfg_t [Stages-1:0] cfg_q;

  // Shift the control down the stages. Synthesis would join copies that are
  // equal from reset on, so the block is kept to leave each copy with its own
  // loads; bits that nothing reads still go.
  (* keep *)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_start_q <= '0;
      stop_q       <= '0;
      cfg_q        <= '0;
    end else begin
      pass_start_q[0] <= pass_start_i;
      stop_q[0]       <= stop_i;
      cfg_q[0]        <= cfg_i;
      for (int unsigned s = 1; s < Stages; s++) begin
        pass_start_q[s] <= pass_start_q[s-1];
        stop_q[s]       <= stop_q[s-1];
        cfg_q[s]        <= cfg_q[s-1];
      end
    end
  end

  assign pass_start_o = pass_start_q[Stages-1];
  assign stop_o       = stop_q[Stages-1];
  assign cfg_o        = cfg_q[Stages-1];

endmodule
