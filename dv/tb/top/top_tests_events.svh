// ---------------------------------------------------------------------------
// top_ho_reject: host handover requests that kg_handover refuses raise the
// handover-reject event (STATUS bit 12) and its counter, one per refusal
// ---------------------------------------------------------------------------

task automatic ho_request(input int unsigned target, input int unsigned source,
                          output logic [31:0] status);
  longint unsigned start;
  wr(KG_HO_REQ, KG_HO_REQ_VALUE(target, source));
  start = cycle;
  do begin
    repeat (50) @(posedge clk);
    rd(KG_HO_STATUS, status);
  end while ((status & KG_HO_STATUS_DONE) == 0 && cycle - start < 20_000);
endtask

task automatic test_ho_reject();
  logic [31:0] data;
  logic [31:0] status;

  do_reset(6);
  repeat (10) @(posedge clk);
  rd(KG_STATUS, data);
  check((data & KG_ST_TRK_HANDOVER_REJECT) == 0, $sformatf("STATUS %h: handover reject set after reset", data));
  rd_expect(KG_EVENT_COUNT(12), 32'd0);

  // Neither channel is configured or synchronized, so each request is refused
  for (int k = 1; k <= 3; k++) begin
    ho_request(k, 0, status);
    note($sformatf("handover %0d from channel 0: HO_STATUS %h", k, status));
    check((status & KG_HO_STATUS_DONE) != 0, $sformatf("handover %0d: no response, HO_STATUS %h", k, status));
    check(KG_HO_STATUS_CODE(status) != 0, $sformatf("handover %0d: not refused, HO_STATUS %h", k, status));
    rd(KG_STATUS, data);
    check((data & KG_ST_TRK_HANDOVER_REJECT) != 0, $sformatf("handover %0d: STATUS %h without the reject event", k, data));
    rd_expect(KG_EVENT_COUNT(12), 32'(k));
  end
endtask
