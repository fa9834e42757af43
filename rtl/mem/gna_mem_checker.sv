// Memory manager checks

module gna_mem_checker
  import gna_pkg::*;
#(
    parameter  int unsigned NumReaders   = 4,
    localparam int unsigned IdCountWidth = $clog2(NumReadIds + 1),
    localparam int unsigned NumWriters   = MemWriters,
    localparam int unsigned ReaderWidth  = $clog2(NumReaders)
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             stop,
    input logic       [  NumReaders-1:0][MemQuotaWidth-1:0] rd_quota,
    input logic                                             ar_grant,
    input logic                                             aw_grant,
    input logic                                             ar_open,
    input logic                                             aw_open,
    input logic       [ ReaderWidth-1:0]                    ar_client,
    input logic       [  AxiIdWidth-1:0]                    id_alloc,
    input logic                                             id_avail,
    input logic                                             id_release,
    input logic       [  AxiIdWidth-1:0]                    id_release_id,
    input logic       [ ReaderWidth-1:0]                    id_release_client,
    input logic       [IdCountWidth-1:0]                    id_outstanding,
    input logic       [IdCountWidth-1:0]                    ids_in_use,
    input logic                                             rd_addr_valid,
    input logic       [ ReaderWidth-1:0]                    rd_addr_client,
    input logic       [  NumWriters-1:0]                    wr_piece_grant,
    input logic       [  NumWriters-1:0]                    wr_piece_valid,
    input logic                                             back_drop,
    input logic                                             status_complete,
    input logic                                             back_complete,
    input logic                                             b_taken,
    input logic       [  NumReaders-1:0]                    rd_piece_grant,
    input wr_client_e                                       aw_client,
    input logic                                             b_expected,
    input logic       [  AxiIdWidth-1:0]                    m_axi_arid_o,
    input addr_t                                            m_axi_araddr_o,
    input logic       [             7:0]                    m_axi_arlen_o,
    input logic                                             m_axi_arvalid_o,
    input logic                                             m_axi_arready_i,
    input logic       [  AxiIdWidth-1:0]                    m_axi_rid_i,
    input logic                                             m_axi_rlast_i,
    input logic                                             m_axi_rvalid_i,
    input logic                                             m_axi_rready_o,
    input addr_t                                            m_axi_awaddr_o,
    input logic       [             7:0]                    m_axi_awlen_o,
    input logic                                             m_axi_awvalid_o,
    input logic                                             m_axi_awready_i,
    input beat_t                                            m_axi_wdata_o,
    input strb_t                                            m_axi_wstrb_o,
    input logic                                             m_axi_wlast_o,
    input logic                                             m_axi_wvalid_o,
    input logic                                             m_axi_wready_i,
    input logic                                             m_axi_bready_o,
    input logic                                             port_error,
    input logic                                             err_report,
    input logic       [  NumWriters-1:0]                    wr_sent_valid
);

  localparam int unsigned PageLineWidth = 12 - $clog2(BeatBytes);

  logic [NumReadIds-1:0] live_q;
  logic [IdCountWidth-1:0] live_count;
  logic [ReaderWidth-1:0] live_client_q[NumReadIds];
  logic [IdCountWidth-1:0] client_count_q[NumReaders];
  logic [IdCountWidth-1:0] quota_eff[NumReaders];
  logic [NumReaders-1:0][MemQuotaWidth-1:0] quota_q;
  logic [NumReadIds-1:0] port_live_q;
  logic [AxiIdWidth-1:0] ar_taken_id_q;

  // Shadow the IDs in flight
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      if (ar_grant) begin
        live_q[id_alloc] <= 1'b1;
        live_client_q[id_alloc] <= ar_client;
      end
      if (id_release) begin
        live_q[id_release_id] <= 1'b0;
      end
    end
  end

  assign live_count = IdCountWidth'($countones(live_q));

  for (genvar c = 0; c < NumReaders; c++) begin : g_quota
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        client_count_q[c] <= '0;
      end else begin
        client_count_q[c] <= client_count_q[c]
            + IdCountWidth'(ar_grant && (ar_client == ReaderWidth'(c)))
            - IdCountWidth'(id_release && (id_release_client == ReaderWidth'(c)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    quota_q <= rd_quota;
  end

  function automatic logic [IdCountWidth-1:0] clamp_quota(logic [MemQuotaWidth-1:0] quota);
    if (quota == '0) begin
      return IdCountWidth'(1);
    end else if (quota > MemQuotaWidth'(NumReadIds)) begin
      return IdCountWidth'(NumReadIds);
    end
    return IdCountWidth'(quota);
  endfunction

  for (genvar c = 0; c < NumReaders; c++) begin : g_quota_eff
    assign quota_eff[c] = clamp_quota(quota_q[c]);
  end

  // Shadow the IDs in use at the AXI ports, from the AR transfer to the last R beat
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_live_q <= '0;
    end else begin
      if (m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i) begin
        port_live_q[m_axi_rid_i] <= 1'b0;
      end
      if (m_axi_arvalid_o && m_axi_arready_i) begin
        port_live_q[m_axi_arid_o] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_arvalid_o && m_axi_arready_i) begin
      ar_taken_id_q <= m_axi_arid_o;
    end
  end

  // The command unit orders an abort against error responses by this latency
  error_report_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      port_error |-> ##MemErrLatency err_report)
  else $error("gna_mem: an error response not reported MemErrLatency cycles after the ports");

  // Read IDs, each written as one expression so that the proof tools take them too
  id_alloc_free :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !ar_grant || (id_avail && !live_q[id_alloc]))
  else $error("gna_mem: read ID %0d allocated while outstanding", id_alloc);

  id_release_live :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !id_release || live_q[id_release_id])
  else $error("gna_mem: read ID %0d released while free", id_release_id);

  id_release_owner :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      !id_release || (live_client_q[id_release_id] == id_release_client))
  else $error("gna_mem: read ID %0d released for the wrong client", id_release_id);

  rid_live :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      !(m_axi_rvalid_i && m_axi_rready_o) || live_q[m_axi_rid_i])
  else $error("gna_mem: R beat for ID %0d that is not outstanding", m_axi_rid_i);

  id_count_match :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) id_outstanding == live_count)
  else $error("gna_mem: outstanding count differs from the IDs in flight");

  for (genvar c = 0; c < NumReaders; c++) begin : g_quota_check
    quota_respected :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
        !(ar_grant && (ar_client == ReaderWidth'(c))) || (client_count_q[c] < quota_eff[c]))
    else $error("gna_mem: read client %0d exceeds its ID quota", c);
  end

  if (NumReaders < (1 << ReaderWidth)) begin : g_client_range
    ar_client_known :
    assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
        !ar_grant || (ar_client < ReaderWidth'(NumReaders)))
    else $error("gna_mem: read granted to reader %0d, which does not exist", ar_client);
  end

  // Read ID use and address events reported to the command unit
  ids_in_use_match :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      ids_in_use == IdCountWidth'($countones(
      port_live_q
  )))
  else
    $error(
        "gna_mem: %0d read IDs reported in use, %0d at the ports",
        ids_in_use,
        $countones(
            port_live_q
        )
    );

  ids_in_use_within :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) ids_in_use <= id_outstanding)
  else $error("gna_mem: more read IDs in use than allocated");

  rd_addr_event :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) rd_addr_valid == $past(
      m_axi_arvalid_o && m_axi_arready_i
  ))
  else $error("gna_mem: read address event does not follow the AR transfer");

  rd_addr_event_client :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      !rd_addr_valid || (rd_addr_client == live_client_q[ar_taken_id_q]))
  else
    $error(
        "gna_mem: read address event names reader %0d, not the owner of ID %0d",
        rd_addr_client,
        ar_taken_id_q
    );

  // Address issue
  ar_payload_select :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !ar_grant || rd_piece_grant[ar_client])
  else $error("gna_mem: AR payload taken from a reader that was not granted");

  aw_payload_select :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !aw_grant || wr_piece_grant[aw_client])
  else $error("gna_mem: AW payload taken from a writer that was not granted");

  ar_grant_open :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !ar_grant || ar_open)
  else $error("gna_mem: AR granted while the AR register is held");

  aw_grant_open :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !aw_grant || aw_open)
  else $error("gna_mem: AW granted while the AW register is held");

  one_address_per_cycle :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !(ar_grant && aw_grant))
  else $error("gna_mem: AR and AW granted in one cycle");

  no_read_during_stop :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) stop |-> !ar_grant)
  else $error("gna_mem: read issued during stop");

  no_back_write_during_stop :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) stop |-> !wr_piece_grant[WR_BACK])
  else $error("gna_mem: write-back burst issued during stop");

  back_drop_without_grant :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) back_drop |-> !wr_piece_grant[WR_BACK])
  else $error("gna_mem: write-back burst granted while dropping");

  aw_status_buffered :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      wr_piece_grant[WR_STATUS] |-> wr_piece_valid[WR_STATUS] && status_complete)
  else $error("gna_mem: status AW before its burst is buffered");

  aw_back_buffered :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      wr_piece_grant[WR_BACK] |-> wr_piece_valid[WR_BACK] && back_complete)
  else $error("gna_mem: write-back AW before its burst is buffered");

  b_for_issued_burst :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) !b_taken || b_expected)
  else $error("gna_mem: B response without an outstanding write burst");

  // AXI bursts stay within a 4 KiB page
  ar_in_page :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      m_axi_arvalid_o |-> ({1'b0, m_axi_araddr_o[11:6]} + m_axi_arlen_o[PageLineWidth:0]) < 7'd64
      && m_axi_arlen_o < 8'd16)
  else $error("gna_mem: AR crosses a 4 KiB boundary");

  aw_in_page :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      m_axi_awvalid_o |-> ({1'b0, m_axi_awaddr_o[11:6]} + m_axi_awlen_o[PageLineWidth:0]) < 7'd64
      && m_axi_awlen_o < 8'd16)
  else $error("gna_mem: AW crosses a 4 KiB boundary");

  // AXI handshakes hold while stalled
  ar_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o
      && $stable(
      m_axi_araddr_o
  ) && $stable(
      m_axi_arlen_o
  ) && $stable(
      m_axi_arid_o
  ))
  else $error("gna_mem: AR changed while stalled");

  aw_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o
      && $stable(
      m_axi_awaddr_o
  ) && $stable(
      m_axi_awlen_o
  ))
  else $error("gna_mem: AW changed while stalled");

  w_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o
      && $stable(
      m_axi_wdata_o
  ) && $stable(
      m_axi_wstrb_o
  ) && $stable(
      m_axi_wlast_o
  ))
  else $error("gna_mem: W changed while stalled");

  ready_high :
  assert property (@(posedge clk_i) rst_ni |-> m_axi_rready_o && m_axi_bready_o)
  else $error("gna_mem: RREADY or BREADY low out of reset");

  reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |->
      !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_rready_o && !m_axi_bready_o)
  else $error("gna_mem: AXI handshake signal high in reset");

  // Report each W transfer to exactly one writer in the next cycle, and nothing else
  sent_follows_w :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1) (wr_sent_valid != '0) |-> $past(
      m_axi_wvalid_o && m_axi_wready_i
  ))
  else $error("gna_mem: written beat reported without a W transfer");

  w_reported_once :
  assert property (@(posedge clk_i) disable iff (rst_ni !== 1'b1)
      m_axi_wvalid_o && m_axi_wready_i |=> $onehot(
      wr_sent_valid
  ))
  else $error("gna_mem: W transfer reported to %b", wr_sent_valid);

endmodule

bind gna_mem gna_mem_checker #(
    .NumReaders(NumReaders)
) u_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .stop             (ctrl.stop),
    .rd_quota         (ctrl.rd_quota),
    .ar_grant         (ar_grant),
    .aw_grant         (aw_grant),
    .ar_open          (u_ar_reg.open_o),
    .aw_open          (u_aw_reg.open_o),
    .ar_client        (ar_client),
    .id_alloc         (id_alloc),
    .id_avail         (id_avail),
    .id_release       (id_release),
    .id_release_id    (id_release_id),
    .id_release_client(id_release_client),
    .id_outstanding   (id_outstanding),
    .ids_in_use       (ctrl.ids_in_use),
    .rd_addr_valid    (ctrl.rd_addr_valid),
    .rd_addr_client   (ctrl.rd_addr_client),
    .wr_piece_grant   (wr_piece_grant),
    .wr_piece_valid   (wr_piece_valid),
    .back_drop        (ctrl.stop),
    .status_complete  (u_status_buf.complete_q != '0),
    .back_complete    (u_back_buf.complete_q != '0),
    .b_taken          (u_wr_chan.b_valid_q),
    .rd_piece_grant   (rd_piece_grant),
    .aw_client        (aw_client),
    .b_expected       (!u_wr_chan.resp_empty),
    .m_axi_arid_o     (m_axi_arid_o),
    .m_axi_araddr_o   (m_axi_araddr_o),
    .m_axi_arlen_o    (m_axi_arlen_o),
    .m_axi_arvalid_o  (m_axi_arvalid_o),
    .m_axi_arready_i  (m_axi_arready_i),
    .m_axi_rid_i      (m_axi_rid_i),
    .m_axi_rlast_i    (m_axi_rlast_i),
    .m_axi_rvalid_i   (m_axi_rvalid_i),
    .m_axi_rready_o   (m_axi_rready_o),
    .m_axi_awaddr_o   (m_axi_awaddr_o),
    .m_axi_awlen_o    (m_axi_awlen_o),
    .m_axi_awvalid_o  (m_axi_awvalid_o),
    .m_axi_awready_i  (m_axi_awready_i),
    .m_axi_wdata_o    (m_axi_wdata_o),
    .m_axi_wstrb_o    (m_axi_wstrb_o),
    .m_axi_wlast_o    (m_axi_wlast_o),
    .m_axi_wvalid_o   (m_axi_wvalid_o),
    .m_axi_wready_i   (m_axi_wready_i),
    .m_axi_bready_o   (m_axi_bready_o),
    .port_error       (rd_error_now || wr_error_now),
    .err_report       (ctrl.err_valid),
    .wr_sent_valid    (wr_sent_valid)
);
