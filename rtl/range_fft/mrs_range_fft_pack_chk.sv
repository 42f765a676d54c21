// Range FFT BFP packer checker

module mrs_range_fft_pack_chk
  import mrs_pkg::*;
(
  input logic                         clk,
  input logic                         rst_n,
  input logic                         issue,
  input logic                         issue_first,
  input logic                         issue_room,
  input logic                         in_valid,
  input logic                         skid_in_ready,
  input logic           [        1:0] enc_in_ready,
  input logic           [        1:0] enc_out_valid,
  input logic                         out_take,
  input logic                         hold_take,
  input logic                         fetch,
  input logic                         enc_parity,
  input logic                         tag_hold,
  input logic                         tag_alone,
  input logic                         tag_slot,
  input logic           [BLOCK_W-1:0] tag_block,
  input logic           [   TX_W-1:0] tag_pair,
  input logic           [ LOOP_W-1:0] tag_loop,
  input mrs_bfp_block_t               block_even,
  input mrs_bfp_block_t               block_odd,
  input logic                         beat_push,
  input logic                         beat_room,
  input logic                         unit_push,
  input logic                         unit_room,
  input logic           [        3:0] open_blocks
);

  typedef struct packed {
    logic              slot;
    logic [TX_W-1:0]   pair;
    logic [LOOP_W-1:0] loop;
  } owner_t;

  owner_t owner      [N_BLOCK_MAX];
  logic   owner_valid[N_BLOCK_MAX];
  owner_t tag_owner;

  assign tag_owner = '{slot: tag_slot, pair: tag_pair, loop: tag_loop};

  // Record which first slot each store entry holds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < N_BLOCK_MAX; b++) begin
        owner_valid[b] <= 1'b0;
      end
    end else if (hold_take) begin
      owner_valid[tag_block] <= 1'b1;
      owner[tag_block]       <= tag_owner;
    end
  end

  // Read data always finds room in the skid queue
  a_issue_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> issue_room);
  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> skid_in_ready);

  // Both encoders move in lock step on the same bin pair
  a_enc_in_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) enc_in_ready[0] == enc_in_ready[1]);
  a_enc_out_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) enc_out_valid[0] == enc_out_valid[1]);
  a_enc_same_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    enc_out_valid[0] |-> (enc_parity == tag_block[0]));

  // Encoder outputs hold while their unit is sent
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (&enc_out_valid) && !out_take |=> (&enc_out_valid) && $stable(
      block_even
  ) && $stable(
      block_odd
  ) && $stable(
      tag_block
  ) && $stable(
      tag_hold
  ) && $stable(
      tag_alone
  ));

  // A second slot pairs with the first slot of its own pair and loop
  a_partner_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch |-> owner_valid[tag_block] && (owner[tag_block] == tag_owner));

  // Unit fields stay inside the BFP range cube
  a_pair_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (&enc_out_valid) |-> (32'(tag_pair) < BFP_PAIRS_MAX) && !(tag_hold && tag_alone));

  // Beats and requests only with room in the shared queues
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_room);
  a_unit_room :
  assert property (@(posedge clk) disable iff (!rst_n) unit_push |-> unit_room);

  // The count of open bin pairs never wraps
  a_open_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (issue && issue_first && !out_take |-> (open_blocks != '1))
    and (out_take && !(issue && issue_first) |-> (open_blocks != '0)));

endmodule
