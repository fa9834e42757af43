// Proof harness for the read ID pool at a small size

module gna_mem_id_pool_formal
  import gna_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [3:0][MemQuotaWidth-1:0] quota,
    input logic                          alloc_req,
    input logic [1:0]                    alloc_client,
    input logic                          release_req,
    input logic [1:0]                    release_id
);

  localparam int unsigned Ids = 4;

  logic avail;
  logic [1:0] alloc_id;
  logic [3:0] quota_ok;
  logic [2:0] outstanding;
  logic alloc;
  logic release_now;
  logic [1:0] release_client;

  // Shadow state: which IDs are in flight and for which client
  logic [Ids-1:0] in_flight_q;
  logic [1:0] owner_q[Ids];

  assign alloc = alloc_req && avail && quota_ok[alloc_client];
  assign release_now = release_req && in_flight_q[release_id];
  assign release_client = owner_q[release_id];

  gna_mem_id_pool #(
      .Ids       (Ids),
      .NumClients(4)
  ) u_pool (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .quota_i         (quota),
      .alloc_i         (alloc),
      .alloc_client_i  (alloc_client),
      .avail_o         (avail),
      .alloc_id_o      (alloc_id),
      .release_i       (release_now),
      .release_id_i    (release_id),
      .release_client_i(release_client),
      .quota_ok_o      (quota_ok),
      .outstanding_o   (outstanding)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      if (release_now) begin
        in_flight_q[release_id] <= 1'b0;
      end
      if (alloc) begin
        in_flight_q[alloc_id] <= 1'b1;
        owner_q[alloc_id] <= alloc_client;
      end
    end
  end

  // Every ID retires once before it is handed out again
  always_comb begin
    if (rst_ni && alloc) begin
      no_reuse : assert (!in_flight_q[alloc_id] || (release_now && release_id == alloc_id));
    end
  end

  // The pool's count matches the IDs in flight, and an ID is free when one is offered
  always_ff @(posedge clk_i) begin
    if (rst_ni && $past(rst_ni)) begin
      count_match : assert (outstanding == 3'($countones(in_flight_q)));
      offer_when_free : assert (avail == (outstanding != 3'(Ids)));
    end
  end

  // Start in reset; the harness alone relies on an initial value
  logic first_cycle = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_ni);
    end
  end

endmodule
