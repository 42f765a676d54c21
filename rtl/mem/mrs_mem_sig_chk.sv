// Cube write signature checker

module mrs_mem_sig_chk
  import mrs_pkg::*;
(
  input logic             clk,
  input logic             rst_n,
  input logic             rc_clear,
  input logic             rc_clear_slot,
  input logic             rc_beat,
  input logic             rc_slot,
  input logic [SIG_W-1:0] rc_sig       [2],
  input logic             dc_clear,
  input logic             dc_clear_slot,
  input logic             dc_beat,
  input logic             dc_slot,
  input logic [SIG_W-1:0] dc_sig       [2]
);

  // A frame writes its cube only after the cube's clear, so a clear never
  // meets a beat of its slot
  a_rc_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    rc_clear && rc_beat |-> rc_clear_slot != rc_slot)
  else $error("range-cube signature of slot %0d cleared while a beat of it is taken", rc_slot);
  a_dc_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_clear && dc_beat |-> dc_clear_slot != dc_slot)
  else $error("Doppler-cube signature of slot %0d cleared while a beat of it is taken", dc_slot);

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({rc_clear, dc_clear, rc_beat, dc_beat}));

  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic             rc_hit;
    logic             rc_cut;
    logic [SIG_W-1:0] rc_value;
    logic             dc_hit;
    logic             dc_cut;
    logic [SIG_W-1:0] dc_value;
    logic [SIG_W-1:0] rc_last_q;
    logic [SIG_W-1:0] dc_last_q;

    assign rc_hit = rc_beat && (rc_slot == 1'(s));
    assign rc_cut = rc_clear && (rc_clear_slot == 1'(s));
    assign dc_hit = dc_beat && (dc_slot == 1'(s));
    assign dc_cut = dc_clear && (dc_clear_slot == 1'(s));
    assign rc_value = rc_sig[s];
    assign dc_value = dc_sig[s];

    always_ff @(posedge clk) begin
      rc_last_q <= rc_value;
      dc_last_q <= dc_value;
    end

    // A cleared signature reads zero two cycles later
    a_rc_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) rc_cut && !rc_hit |-> ##2 rc_value == '0);
    a_dc_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) dc_cut && !dc_hit |-> ##2 dc_value == '0);

    // Only a beat or a clear of the slot moves its signature
    a_rc_still :
    assert property (@(posedge clk) disable iff (!rst_n)
      !rc_hit && !rc_cut |=> ##1 rc_value == rc_last_q);
    a_dc_still :
    assert property (@(posedge clk) disable iff (!rst_n)
      !dc_hit && !dc_cut |=> ##1 dc_value == dc_last_q);
  end

endmodule
