// BFP encoder with its source, stalling sink and result record

module tb_bfp_enc_port
  import mrs_pkg::*;
#(
  parameter int unsigned LANES = 1,
  parameter int unsigned TAG_W = 10,
  parameter int unsigned UNIT  = 0
) (
  input logic            clk,
  input logic            rst_n,
  input longint unsigned cycle,
  input int unsigned     active,
  input int unsigned     gap_pct,
  input int unsigned     stall_pct,
  input int              out_fd
);

  localparam int unsigned BEATS = N_RX / LANES;
  localparam int unsigned IN_W = LANES * $bits(mrs_cplx16_t) + TAG_W;

  logic                        in_valid;
  logic                        in_ready;
  logic            [ IN_W-1:0] in_data;
  mrs_cplx16_t     [LANES-1:0] in_sample;
  logic            [TAG_W-1:0] in_tag;
  logic                        out_valid;
  logic                        out_ready;
  mrs_bfp_block_t              out_block;
  logic            [TAG_W-1:0] out_tag;
  int unsigned                 beat_count;
  longint unsigned             results;

  assign in_sample = in_data[IN_W-1:TAG_W];
  assign in_tag    = in_data[TAG_W-1:0];

  mrs_tb_stream_src #(
    .W(IN_W)
  ) u_src (
    .clk  (clk),
    .valid(in_valid),
    .data (in_data),
    .ready(in_ready)
  );

  mrs_bfp_enc #(
    .LANES(LANES),
    .TAG_W(TAG_W)
  ) u_enc (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_sample(in_sample),
    .in_tag   (in_tag),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_block(out_block),
    .out_tag  (out_tag)
  );

  // Send the first beats of a block, all of them unless limited
  task automatic send_block(input logic signed [SAMPLE_W-1:0] comp[2*N_RX],
                            input logic [TAG_W-1:0] tag, input int unsigned beats);
    logic [IN_W-1:0] item;
    u_src.gap_pct = gap_pct;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        item[TAG_W+32*lane+:16]    = comp[2*(beat*LANES+lane)];
        item[TAG_W+32*lane+16+:16] = comp[2*(beat*LANES+lane)+1];
      end
      // Only the first beat's tag counts, so later beats carry noise
      item[TAG_W-1:0] = (beat == 0) ? tag : TAG_W'($urandom);
      u_src.send(item);
    end
  endtask

  task automatic idle();
    u_src.idle();
  endtask

  // Stall the result at random while this encoder is under test
  always @(negedge clk) begin
    out_ready <= !rst_n || (active != UNIT) || (int'($urandom_range(99)) >= int'(stall_pct));
  end

  // Record the last beat of each block and each result
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= 0;
      results    <= 0;
    end else begin
      if (in_valid && in_ready) begin
        beat_count <= (beat_count == BEATS - 1) ? 0 : beat_count + 1;
        if (beat_count == BEATS - 1) $fdisplay(out_fd, "A %0d", cycle);
      end
      if (out_valid && out_ready) begin
        $fdisplay(out_fd, "O %0d %0d %h", out_tag, cycle, out_block);
        results <= results + 1;
      end
    end
  end

endmodule
