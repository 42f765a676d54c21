// BFP block encoder

module mrs_bfp_enc
  import mrs_pkg::*;
#(
  parameter int unsigned LANES = 1,
  parameter int unsigned TAG_W = 1
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       in_valid,
  output logic                       in_ready,
  input  mrs_cplx16_t    [LANES-1:0] in_sample,
  input  logic           [TAG_W-1:0] in_tag,
  output logic                       out_valid,
  input  logic                       out_ready,
  output mrs_bfp_block_t             out_block,
  output logic           [TAG_W-1:0] out_tag
);

  localparam int unsigned BEATS = N_RX / LANES;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned COMPONENTS = 2 * LANES;
  localparam int unsigned NODES = 2 * COMPONENTS - 1;
  localparam int unsigned SCALES = (BFP_EXP_MAX + 1) << BFP_FRAC_W;
  localparam int unsigned T_W = SAMPLE_W + 3;
  localparam int unsigned PART_W = T_W + BFP_RECIP_W / 2 + 1;
  localparam int unsigned MANT_WIDE_W = PART_W + 1 - (BFP_RECIP_SHIFT - BFP_RECIP_W / 2);

  // The peak search stops three levels down, and the merge stage does the rest
  localparam int unsigned CUT = (COMPONENTS > 8) ? COMPONENTS / 8 : 1;
  localparam int unsigned CUT_NODES = 2 * CUT - 1;

  // Advances from the last beat of a block to the read of its first beat
  localparam int unsigned PICK_STAGES = 4;

  // The store holds enough blocks that no beat is overwritten before its read
  localparam int unsigned BLOCKS = 1 + (PICK_STAGES + BEATS - 2) / BEATS;
  localparam int unsigned DEPTH = BLOCKS * BEATS;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic                            advance;
  logic                            accept;
  logic          [     BEAT_W-1:0] in_beat;
  logic                            in_first;
  logic                            in_last;
  logic          [      PTR_W-1:0] wr_ptr;
  mrs_cplx16_t   [      LANES-1:0] store       [        DEPTH];

  logic                            take_valid;
  logic                            take_first;
  logic                            take_last;
  mrs_cplx16_t   [      LANES-1:0] take_sample;
  logic          [      TAG_W-1:0] take_tag;
  logic signed   [   SAMPLE_W-1:0] tree_high   [CUT-1:NODES-1];
  logic signed   [   SAMPLE_W-1:0] tree_low    [CUT-1:NODES-1];

  logic                            peak_valid;
  logic                            peak_first;
  logic                            peak_last;
  logic signed   [   SAMPLE_W-1:0] peak_high   [          CUT];
  logic signed   [   SAMPLE_W-1:0] peak_low    [          CUT];
  logic signed   [   SAMPLE_W-1:0] cut_high    [    CUT_NODES];
  logic signed   [   SAMPLE_W-1:0] cut_low     [    CUT_NODES];
  logic          [      TAG_W-1:0] peak_tag;
  logic signed   [   SAMPLE_W-1:0] merge_high;
  logic signed   [   SAMPLE_W-1:0] merge_low;

  logic                            block_done;
  logic signed   [   SAMPLE_W-1:0] block_high;
  logic signed   [   SAMPLE_W-1:0] block_low;
  logic          [      TAG_W-1:0] block_tag;

  logic          [     SCALES-1:0] fits;
  logic          [  BFP_EXP_W-1:0] pick_exp;
  logic          [ BFP_FRAC_W-1:0] pick_frac;

  logic                            scale_valid;
  logic          [  BFP_EXP_W-1:0] scale_exp;
  logic          [ BFP_FRAC_W-1:0] scale_frac;
  logic          [      TAG_W-1:0] scale_tag;

  logic                            read_now;
  logic          [     BEAT_W-1:0] rd_beat;
  logic          [      PTR_W-1:0] rd_ptr;
  mrs_cplx16_t   [      LANES-1:0] read_sample;

  logic                            load_valid;
  logic                            load_last;
  logic          [     BEAT_W-1:0] load_beat;
  mrs_cplx16_t   [      LANES-1:0] load_sample;
  logic          [  BFP_EXP_W-1:0] load_exp;
  logic          [ BFP_FRAC_W-1:0] load_frac;
  logic          [      TAG_W-1:0] load_tag;
  logic signed   [        T_W-1:0] scaled      [        LANES] [2];

  logic                            prep_valid;
  logic                            prep_last;
  logic          [     BEAT_W-1:0] prep_beat;
  logic signed   [        T_W-1:0] prep_scaled [        LANES] [2];
  logic          [  BFP_EXP_W-1:0] prep_exp;
  logic          [ BFP_FRAC_W-1:0] prep_frac;
  logic          [BFP_RECIP_W-1:0] prep_recip;
  logic          [      TAG_W-1:0] prep_tag;
  logic signed   [     PART_W-1:0] part_low    [        LANES] [2];
  logic signed   [     PART_W-1:0] part_high   [        LANES] [2];

  logic                            mul_valid;
  logic                            mul_last;
  logic          [     BEAT_W-1:0] mul_beat;
  logic signed   [     PART_W-1:0] mul_low     [        LANES] [2];
  logic signed   [     PART_W-1:0] mul_high    [        LANES] [2];
  logic          [  BFP_EXP_W-1:0] mul_exp;
  logic          [ BFP_FRAC_W-1:0] mul_frac;
  logic          [      TAG_W-1:0] mul_tag;
  logic signed   [MANT_WIDE_W-1:0] mant_wide   [        LANES] [2];

  mrs_bfp_mant_t [       N_RX-1:0] out_mant;
  logic          [  BFP_EXP_W-1:0] out_exp;
  logic          [ BFP_FRAC_W-1:0] out_frac;

  // Stall every stage together while the output waits
  assign advance  = !out_valid || out_ready;
  assign in_ready = advance;
  assign accept   = in_valid && advance;
  assign in_first = (in_beat == '0);
  assign in_last  = (in_beat == BEAT_W'(BEATS - 1));

  // Count beats and store slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat <= '0;
      wr_ptr  <= '0;
    end else if (accept) begin
      in_beat <= in_last ? '0 : in_beat + 1'b1;
      wr_ptr  <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
    end
  end

  // Hold the samples while the scale is chosen
  always_ff @(posedge clk) begin
    if (accept) begin
      store[wr_ptr] <= in_sample;
    end
  end

  // Take the beat for the peak search
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid <= 1'b0;
    end else if (advance) begin
      take_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      take_first  <= in_first;
      take_last   <= in_last;
      take_sample <= in_sample;
      if (in_first) begin
        take_tag <= in_tag;
      end
    end
  end

  // Find the beat's largest and smallest component
  for (genvar j = 0; j < COMPONENTS; j++) begin : g_leaf
    assign tree_high[COMPONENTS-1+j] = (j % 2 == 0) ? take_sample[j/2].i : take_sample[j/2].q;
    assign tree_low[COMPONENTS-1+j]  = tree_high[COMPONENTS-1+j];
  end

  for (genvar n = CUT - 1; n < COMPONENTS - 1; n++) begin : g_node
    assign tree_high[n] = (tree_high[2*n+1] > tree_high[2*n+2]) ? tree_high[2*n+1] : tree_high[2*n+2];
    assign tree_low[n] = (tree_low[2*n+1] < tree_low[2*n+2]) ? tree_low[2*n+1] : tree_low[2*n+2];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_valid <= 1'b0;
    end else if (advance) begin
      peak_valid <= take_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && take_valid) begin
      peak_first <= take_first;
      peak_last  <= take_last;
      peak_high  <= tree_high[CUT-1:CUT_NODES-1];
      peak_low   <= tree_low[CUT-1:CUT_NODES-1];
      peak_tag   <= take_tag;
    end
  end

  // Finish the search and merge the beat peaks of the block
  for (genvar j = 0; j < CUT; j++) begin : g_cut_leaf
    assign cut_high[CUT-1+j] = peak_high[j];
    assign cut_low[CUT-1+j]  = peak_low[j];
  end

  for (genvar n = 0; n < CUT - 1; n++) begin : g_cut_node
    assign cut_high[n] = (cut_high[2*n+1] > cut_high[2*n+2]) ? cut_high[2*n+1] : cut_high[2*n+2];
    assign cut_low[n]  = (cut_low[2*n+1] < cut_low[2*n+2]) ? cut_low[2*n+1] : cut_low[2*n+2];
  end

  assign merge_high = (peak_first || (cut_high[0] > block_high)) ? cut_high[0] : block_high;
  assign merge_low  = (peak_first || (cut_low[0] < block_low)) ? cut_low[0] : block_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_done <= 1'b0;
    end else if (advance) begin
      block_done <= peak_valid && peak_last;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && peak_valid) begin
      block_high <= merge_high;
      block_low  <= merge_low;
      block_tag  <= peak_tag;
    end
  end

  // Compare the block peaks with the bounds of every scale, and pick the
  // smallest scale that fits
  mrs_bfp_enc_bound u_bound (
    .peak_high(block_high),
    .peak_low (block_low),
    .fits     (fits)
  );

  mrs_bfp_enc_pick u_pick (
    .fits(fits),
    .exp (pick_exp),
    .frac(pick_frac)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_valid <= 1'b0;
    end else if (advance) begin
      scale_valid <= block_done;
    end
  end

  // Keep the scale for every beat of the block's read
  always_ff @(posedge clk) begin
    if (advance && block_done) begin
      scale_exp  <= pick_exp;
      scale_frac <= pick_frac;
      scale_tag  <= block_tag;
    end
  end

  // Read the block's beats once its scale is known
  assign read_now = scale_valid || (rd_beat != '0);

  // Select the slot by an AND-OR mux, which also holds for a depth that is
  // not a power of two
  always_comb begin
    read_sample = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      read_sample |= (rd_ptr == PTR_W'(slot)) ? store[slot] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_beat <= '0;
      rd_ptr  <= '0;
    end else if (advance && read_now) begin
      rd_beat <= (rd_beat == BEAT_W'(BEATS - 1)) ? '0 : rd_beat + 1'b1;
      rd_ptr  <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else if (advance) begin
      load_valid <= read_now;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && read_now) begin
      load_last   <= (rd_beat == BEAT_W'(BEATS - 1));
      load_beat   <= rd_beat;
      load_sample <= read_sample;
      load_exp    <= scale_exp;
      load_frac   <= scale_frac;
      load_tag    <= scale_tag;
    end
  end

  // Scale every component: offset, partial products, sum
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar part = 0; part < 2; part++) begin : g_part
      mrs_bfp_enc_prep u_prep (
        .component((part == 0) ? load_sample[lane].i : load_sample[lane].q),
        .exp      (load_exp),
        .frac     (load_frac),
        .scaled   (scaled[lane][part])
      );

      mrs_bfp_enc_mul u_mul (
        .scaled   (prep_scaled[lane][part]),
        .recip    (prep_recip),
        .part_low (part_low[lane][part]),
        .part_high(part_high[lane][part])
      );

      mrs_bfp_enc_round u_round (
        .part_low (mul_low[lane][part]),
        .part_high(mul_high[lane][part]),
        .mant_wide(mant_wide[lane][part])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_valid <= 1'b0;
      mul_valid  <= 1'b0;
    end else if (advance) begin
      prep_valid <= load_valid;
      mul_valid  <= prep_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && load_valid) begin
      prep_last   <= load_last;
      prep_beat   <= load_beat;
      prep_scaled <= scaled;
      prep_exp    <= load_exp;
      prep_frac   <= load_frac;
      prep_recip  <= BFP_RECIP[load_frac];
      prep_tag    <= load_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && prep_valid) begin
      mul_last <= prep_last;
      mul_beat <= prep_beat;
      mul_low  <= part_low;
      mul_high <= part_high;
      mul_exp  <= prep_exp;
      mul_frac <= prep_frac;
      mul_tag  <= prep_tag;
    end
  end

  // Place the mantissas of the beat in the block. The scale never lets a
  // mantissa leave the 7-bit range, so the top bits are dropped unchecked.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= mul_valid && mul_last;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && mul_valid) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        if (mul_beat == BEAT_W'(beat)) begin
          for (int lane = 0; lane < LANES; lane++) begin
            out_mant[beat*LANES+lane].i <= BFP_MANT_W'(mant_wide[lane][0]);
            out_mant[beat*LANES+lane].q <= BFP_MANT_W'(mant_wide[lane][1]);
          end
        end
      end
      out_exp  <= mul_exp;
      out_frac <= mul_frac;
      out_tag  <= mul_tag;
    end
  end

  assign out_block = '{mant: out_mant, reserved: '0, frac: out_frac, exp: out_exp};

endmodule
