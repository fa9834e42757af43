// Status record write

module gna_cmd_status_write
  import gna_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    // Held until done_o: write the record below as one beat
    input  logic            active_i,
    input  addr_t           addr_i,
    input  beat_t           data_i,
    input  strb_t           strb_i,
    // The address is accepted and the response not yet taken
    output logic            posted_o,
    // One cycle each: the address is presented, the response is taken
    output logic            request_o,
    output logic            done_o,
    output logic            failed_o,
           gna_wr_if.client wr
);

  typedef enum logic [1:0] {
    PH_REQ,
    PH_DATA,
    PH_WAIT
  } phase_e;

  phase_e phase_q;

  // Step through request, data and response
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q <= PH_REQ;
    end else if (active_i) begin
      unique case (phase_q)
        PH_REQ:  if (wr.req_ready) phase_q <= PH_DATA;
        PH_DATA: if (wr.data_ready) phase_q <= PH_WAIT;
        PH_WAIT: if (wr.rsp_valid) phase_q <= PH_REQ;
        default: phase_q <= PH_REQ;
      endcase
    end
  end

  assign wr.req_valid = active_i && (phase_q == PH_REQ);
  assign wr.req_addr = addr_i;
  assign wr.req_beats_m1 = '0;
  assign wr.data_valid = active_i && (phase_q == PH_DATA);
  assign wr.data = data_i;
  assign wr.strb = strb_i;
  assign wr.data_last = 1'b1;
  assign wr.data_mark = '0;

  assign posted_o = active_i && (phase_q inside {PH_DATA, PH_WAIT});
  assign request_o = wr.req_valid;
  assign done_o = active_i && (phase_q == PH_WAIT) && wr.rsp_valid;
  assign failed_o = done_o && wr.rsp_err;

endmodule
