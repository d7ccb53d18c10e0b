// Directory probe engine checker

// The reset is asynchronous in the design and is only sampled here by disable iff.
/* verilator lint_off SYNCASYNCNET */

module lt_dir_chk #(
    parameter int NUM_CORES = 4,
    parameter int ISSUERS = 32,
    parameter int ISSUER_W = 5,
    parameter int LA_W = 38
) (
    input logic clk,
    input logic rst_n,
    input logic tp_probe_t4,
    input logic [ISSUER_W-1:0] tp_probe_issuer_t4,
    input logic [NUM_CORES-1:0] tp_probe_cores_t4,
    input logic [LA_W-1:0] tp_probe_addr_t4,
    input logic mshr_probe_valid,
    input logic [ISSUER_W-1:0] mshr_probe_issuer,
    input logic [NUM_CORES-1:0] mshr_probe_cores,
    input logic [LA_W-1:0] mshr_probe_addr,
    input logic [ISSUERS-1:0] pend,
    input logic [ISSUERS*NUM_CORES-1:0] waiting,
    input logic [ISSUERS-1:0] pick_pool,
    input logic [ISSUER_W-1:0] rr_ptr,
    input logic send_load,
    input logic pick_found,
    input logic [ISSUER_W-1:0] pick_issuer,
    input logic [ISSUERS-1:0] dir_probe_done,
    input logic bk_prb_valid,
    input logic bk_prb_ready,
    input logic [NUM_CORES-1:0] bk_prb_cores,
    input logic bk_prb_type,
    input logic [ISSUER_W-1:0] bk_prb_issuer,
    input logic [LA_W-1:0] bk_prb_addr
);

  // Keep the probe port stable until it is taken
  lt_hs_chk #(
      .WIDTH(NUM_CORES + 1 + ISSUER_W + LA_W)
  ) u_prb_hs (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bk_prb_valid),
      .ready(bk_prb_ready),
      .payload({bk_prb_cores, bk_prb_type, bk_prb_issuer, bk_prb_addr})
  );

  // Give each issuer at most one open probe
  a_one_probe_per_issuer :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_probe_t4 |-> !pend[tp_probe_issuer_t4] &&
      waiting[tp_probe_issuer_t4*NUM_CORES+:NUM_CORES] == '0)
  else $error("lt_dir_chk: second probe for issuer %0d in %m", tp_probe_issuer_t4);

  a_one_mshr_probe_per_issuer :
  assert property (@(posedge clk) disable iff (!rst_n)
      mshr_probe_valid |-> !pend[mshr_probe_issuer] &&
      waiting[mshr_probe_issuer*NUM_CORES+:NUM_CORES] == '0 &&
      !(tp_probe_t4 && tp_probe_issuer_t4 == mshr_probe_issuer))
  else $error("lt_dir_chk: second probe for MSHR issuer %0d in %m", mshr_probe_issuer);

  a_mshr_probe_targets :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_probe_valid |-> mshr_probe_cores != '0)
  else $error("lt_dir_chk: MSHR probe with no target core in %m");

  // Probe at least one core
  a_probe_targets :
  assert property (@(posedge clk) disable iff (!rst_n) tp_probe_t4 |-> tp_probe_cores_t4 != '0)
  else $error("lt_dir_chk: probe with no target core in %m");

  a_port_targets :
  assert property (@(posedge clk) disable iff (!rst_n) bk_prb_valid |-> bk_prb_cores != '0)
  else $error("lt_dir_chk: probe sent to no core in %m");

  // Send only pending probes
  a_send_pending :
  assert property (@(posedge clk) disable iff (!rst_n) bk_prb_valid |-> pend[bk_prb_issuer])
  else $error("lt_dir_chk: probe sent for idle issuer %0d in %m", bk_prb_issuer);

  // Finish a probe only after it was sent
  generate
    for (genvar issuer = 0; issuer < ISSUERS; issuer++) begin : g_done
      a_done_after_send :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          dir_probe_done[issuer]
      ) |-> !$past(
          pend[issuer]
      ))
      else $error("lt_dir_chk: issuer %0d done before its probe was sent in %m", issuer);
    end
  endgenerate

  // Serve pending issuers in ascending order from the round-robin pointer
  logic rr_found;
  logic [ISSUER_W-1:0] rr_expected;
  int rr_waiting;

  always_comb begin
    rr_found = 1'b0;
    rr_expected = '0;
    rr_waiting = 0;
    for (int step = 0; step < ISSUERS; step++) begin
      automatic int candidate = (int'(rr_ptr) + step) % ISSUERS;
      if (pick_pool[candidate]) begin
        rr_waiting++;
        if (!rr_found) begin
          rr_found = 1'b1;
          rr_expected = ISSUER_W'(candidate);
        end
      end
    end
  end

  a_rr_found :
  assert property (@(posedge clk) disable iff (!rst_n) pick_found == rr_found)
  else $error("lt_dir_chk: pending probe not seen by the round robin in %m");

  a_rr_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_load && pick_found |-> pick_issuer == rr_expected)
  else
    $error(
        "lt_dir_chk: issuer %0d picked, expected %0d after pointer %0d in %m",
        pick_issuer,
        rr_expected,
        rr_ptr
    );

  // Keep at most one probe per core and line outstanding
  logic [LA_W-1:0] open_addr[ISSUERS];

  always_ff @(posedge clk) begin
    if (tp_probe_t4) open_addr[tp_probe_issuer_t4] <= tp_probe_addr_t4;
    if (mshr_probe_valid) open_addr[mshr_probe_issuer] <= mshr_probe_addr;
  end

  function automatic logic line_open(input logic [LA_W-1:0] addr, input logic [NUM_CORES-1:0] cores,
                                     input int skip);
    for (int issuer = 0; issuer < ISSUERS; issuer++) begin
      if (issuer != skip && open_addr[issuer] == addr &&
          (waiting[issuer*NUM_CORES+:NUM_CORES] & cores) != '0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  a_one_probe_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) tp_probe_t4 |-> !line_open(
      tp_probe_addr_t4, tp_probe_cores_t4, int'(tp_probe_issuer_t4)
  ))
  else
    $error(
        "lt_dir_chk: issuer %0d probes line %h while another probe of it to the same core is open in %m",
        tp_probe_issuer_t4,
        tp_probe_addr_t4
    );

  a_one_mshr_probe_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_probe_valid |-> !line_open(
      mshr_probe_addr, mshr_probe_cores, int'(mshr_probe_issuer)
  ) && !(tp_probe_t4 && tp_probe_addr_t4 == mshr_probe_addr &&
         (tp_probe_cores_t4 & mshr_probe_cores) != '0))
  else
    $error(
        "lt_dir_chk: MSHR issuer %0d probes line %h while another probe of it to the same core is open in %m",
        mshr_probe_issuer,
        mshr_probe_addr
    );

  c_probe_sent :
  cover property (@(posedge clk) disable iff (!rst_n) bk_prb_valid && bk_prb_ready);

  c_rr_choice :
  cover property (@(posedge clk) disable iff (!rst_n) send_load && rr_waiting > 1);

endmodule

bind lt_dir_probe lt_dir_chk #(
    .NUM_CORES(NUM_CORES),
    .ISSUERS(ISSUERS),
    .ISSUER_W(PRB_ISSUER_W),
    .LA_W(LA_W)
) u_lt_dir_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tp_probe_t4(tp_probe_t4),
    .tp_probe_issuer_t4(tp_probe_issuer_t4),
    .tp_probe_cores_t4(tp_probe_cores_t4),
    .tp_probe_addr_t4(tp_probe_addr_t4),
    .mshr_probe_valid(mshr_probe_valid),
    .mshr_probe_issuer(mshr_probe_issuer),
    .mshr_probe_cores(mshr_probe_cores),
    .mshr_probe_addr(mshr_probe_addr),
    .pend(pend_q),
    .waiting(wait_q),
    .pick_pool(pick_pool),
    .rr_ptr(rr_ptr_q),
    .send_load(send_load),
    .pick_found(pick_found),
    .pick_issuer(pick_issuer),
    .dir_probe_done(dir_probe_done),
    .bk_prb_valid(bk_prb_valid),
    .bk_prb_ready(bk_prb_ready),
    .bk_prb_cores(bk_prb_cores),
    .bk_prb_type(bk_prb_type),
    .bk_prb_issuer(bk_prb_issuer),
    .bk_prb_addr(bk_prb_addr)
);

/* verilator lint_on SYNCASYNCNET */
