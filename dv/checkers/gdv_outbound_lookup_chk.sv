module gdv_outbound_lookup_chk
  import gdv_pkg::*;
  import gdv_outbound_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          lookup_issue_valid,
    input logic                                          issue_lookup_ready,
    input logic                                          merge_lookup_done_valid,
    input logic                                          head_valid_q,
    input logic                                          spare_valid_q,
    input logic                                          issue_valid_q,
    input logic                                          skid_valid_q,
    input logic [OUT_ID_ENTRIES-1:0]                     entry_valid_q,
    input logic [OUT_ID_ENTRIES-1:0][       FW_ID_W-1:0] entry_id_q,
    input logic [OUT_ID_ENTRIES-1:0][OUT_INFLIGHT_W-1:0] entry_count_q,
    input logic [OUT_ID_ENTRIES-1:0]                     entry_done,
    input logic [OUT_INFLIGHT_W-1:0]                     inflight_q,
    input logic [     NUM_HOSTS-1:0]                     link_lookup_down,
    input logic                                          req_pop,
    input logic                                          issue_fire,
    input logic [     NUM_HOSTS-1:0]                     head_down,
    input logic [     NUM_HOSTS-1:0]                     issue_down
);

  // in-flight count matches the table and never wraps
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= OUT_INFLIGHT_W'(OUT_INFLIGHT));
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_lookup_done_valid |-> (entry_done != '0));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_done));

  for (genvar e = 0; e < OUT_ID_ENTRIES; e++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid_q[e] == (entry_count_q[e] != '0));

    // one entry per id
    for (genvar f = e + 1; f < OUT_ID_ENTRIES; f++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n)
          entry_valid_q[e] && entry_valid_q[f] |-> entry_id_q[e] != entry_id_q[f]);
    end
  end

  // the spare and skid entries fill only behind the one they back
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid_q |-> head_valid_q);
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> issue_valid_q);

  // down records only grow while their request waits, and take each cycle's link state
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid_q && !req_pop |=> (head_down & $past(head_down)) == $past(head_down));
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid_q && !issue_fire |=> (issue_down & $past(issue_down)) == $past(issue_down));
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid_q && !req_pop |=> (head_down & $past(link_lookup_down)) == $past(link_lookup_down));

  // an offered burst stays offered
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_issue_valid && !issue_lookup_ready |=> lookup_issue_valid);

endmodule

bind gdv_outbound_lookup gdv_outbound_lookup_chk u_chk (.*);
