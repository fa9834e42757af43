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

  // One response per request, in request order
  logic                      rsp_valid;
  logic                      rsp_err;

  modport client(
      output req_valid, req_addr, req_beats_m1,
      input req_ready,
      output data_valid, data, strb, data_last,
      input data_ready,
      input rsp_valid, rsp_err
  );

  modport mem(
      input req_valid, req_addr, req_beats_m1,
      output req_ready,
      input data_valid, data, strb, data_last,
      output data_ready,
      output rsp_valid, rsp_err
  );

endinterface
