// Write client port of gna_mem

interface gna_wr_if;
  import gna_pkg::*;

  // Burst request, followed by beats_m1 + 1 data beats
  logic                      req_valid;
  logic                      req_ready;
  addr_t                     req_addr;
  logic  [ReqBeatsWidth-1:0] req_beats_m1;

  logic                      data_valid;
  logic                      data_ready;
  beat_t                     data;
  strb_t                     strb;
  logic                      data_last;
  logic  [  WrMarkWidth-1:0] data_mark;

  // Each beat with its mark, a cycle after its transfer on W. Beats that a
  // stop drops are never reported.
  logic                      sent_valid;
  logic  [  WrMarkWidth-1:0] sent_mark;

  // One response per request, in request order
  logic                      rsp_valid;
  logic                      rsp_err;

  modport client(
      output req_valid, req_addr, req_beats_m1,
      input req_ready,
      output data_valid, data, strb, data_last, data_mark,
      input data_ready,
      input rsp_valid, rsp_err,
      input sent_valid, sent_mark
  );

  modport mem(
      input req_valid, req_addr, req_beats_m1,
      output req_ready,
      input data_valid, data, strb, data_last, data_mark,
      output data_ready,
      output rsp_valid, rsp_err,
      output sent_valid, sent_mark
  );

endinterface
