// Read client port of gna_mem

interface gna_rd_if;
  import gna_pkg::*;

  // Request: beats_m1 + 1 consecutive 64-byte beats from a 64-byte aligned address
  logic                           req_valid;
  logic                           req_ready;
  addr_t                          req_addr;
  logic      [ ReqBeatsWidth-1:0] req_beats_m1;
  read_tag_t                      req_tag;

  // Response beats, in any order, never back-pressured
  logic                           rsp_valid;
  beat_t                          rsp_data;
  read_tag_t                      rsp_tag;
  logic      [BeatIndexWidth-1:0] rsp_beat;
  logic                           rsp_err;

  modport client(
      output req_valid, req_addr, req_beats_m1, req_tag,
      input req_ready,
      input rsp_valid, rsp_data, rsp_tag, rsp_beat, rsp_err
  );

  modport mem(
      input req_valid, req_addr, req_beats_m1, req_tag,
      output req_ready,
      output rsp_valid, rsp_data, rsp_tag, rsp_beat, rsp_err
  );

endinterface
