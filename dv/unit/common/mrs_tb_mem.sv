// Range cube and Doppler cube memory model

module mrs_tb_mem
  import mrs_pkg::*;
  import mrs_tb_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
        mrs_wr_if.engine rc_wr,
        mrs_rd_if.engine tile_rd,
        mrs_wr_if.engine dc_wr
);

  typedef struct {
    int         block;
    int         tx;
    int         beats;
    logic [3:0] tag;
    longint     ready_at;
  } tile_req_t;

  typedef struct {
    longint ready_at;
    logic   error;
  } rsp_t;

  // Knobs, set by the testbench before reset ends
  int                         lat_min = 40;
  int                         lat_max = 40;
  int                         tile_ready_pct = 100;
  int                         tile_gap_pct = 0;
  int                         dc_req_ready_pct = 100;
  int                         dc_data_ready_pct = 100;
  int                         rsp_lat_min = 40;
  int                         rsp_lat_max = 40;
  int                         rc_req_ready_pct = 100;
  int                         rc_data_ready_pct = 100;
  int                         rc_rsp_lat_min = 40;
  int                         rc_rsp_lat_max = 40;
  bit                         shared_bw = 1'b0;

  // Cube format and chirp count of each slot's frame; a BFP tile is 4 N_l beats
  bit                         slot_bfp                [2] = '{1'b0, 1'b0};
  int                         slot_loops              [2] = '{N_LOOP_MAX, N_LOOP_MAX};

  int                         errors = 0;
  longint                     cycle = 0;

  // Range cube in tile order, and the answers to give
  logic      [AXI_DATA_W-1:0] tiles                   [TILE_MEM_BEATS];
  bit                         tile_error              [int];
  bit                         write_error             [int];

  // Doppler cube units received, for the testbench to take
  dc_unit_t                   dc_units                [             $];

  mrs_mreq_t                  rc_req_queue            [             $];
  logic      [AXI_DATA_W-1:0] rc_beat_queue           [             $];
  longint                     rc_rsp_queue            [             $];
  int                         rc_beats_in_unit;
  tile_req_t                  tile_queue              [             $];
  int                         tile_beat;
  bit                         grant_read;
  mrs_mreq_t                  dc_req_queue            [             $];
  logic      [AXI_DATA_W-1:0] dc_beat_queue           [             $];
  rsp_t                       dc_rsp_queue            [             $];
  int                         dc_beats_in_unit;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic fail(string message);
    $display("mrs_tb_mem: FAIL cycle %0d: %s", cycle, message);
    errors++;
  endtask

  task automatic load(string path);
    $readmemh(path, tiles);
  endtask

  task automatic fail_tile_beat(int block, int tx, int beat);
    tile_error[tile_key(block, tx, beat)] = 1'b1;
  endtask

  task automatic fail_unit(int range, int doppler, int group);
    write_error[cell_key(range, doppler, group)] = 1'b1;
  endtask

  function automatic int tile_beats(logic slot);
    return slot_bfp[slot] ? 4 * slot_loops[slot] : TILE_BEATS;
  endfunction

  task automatic clear_errors();
    tile_error.delete();
    write_error.delete();
  endtask

  // Cube writes taken and not yet answered
  function automatic int writes_pending();
    return dc_req_queue.size() + dc_beat_queue.size() + dc_rsp_queue.size();
  endfunction

  function automatic int rc_writes_pending();
    return rc_req_queue.size() + rc_beat_queue.size() + rc_rsp_queue.size();
  endfunction

  // Range cube writes: pair requests with their beats, store them, answer in order
  always @(posedge clk) begin
    if (!rst_n) begin
      rc_req_queue.delete();
      rc_beat_queue.delete();
      rc_rsp_queue.delete();
      rc_beats_in_unit <= 0;
      rc_wr.req_ready  <= 1'b0;
      rc_wr.data_ready <= 1'b0;
      rc_wr.rsp_valid  <= 1'b0;
      rc_wr.rsp_error  <= 1'b0;
      rc_wr.rsp_tag    <= '0;
    end else begin
      if (rc_wr.req_valid && rc_wr.req_ready) rc_req_queue.push_back(rc_wr.req);
      if (rc_wr.data_valid && rc_wr.data_ready) begin
        if (rc_wr.data_last !== (rc_beats_in_unit == RC_UNIT_BEATS - 1))
          fail("range cube beat with a wrong last flag");
        rc_beats_in_unit <= (rc_beats_in_unit + 1) % RC_UNIT_BEATS;
        rc_beat_queue.push_back(rc_wr.data);
      end
      if (rc_req_queue.size() != 0 && rc_beat_queue.size() >= RC_UNIT_BEATS) begin
        mrs_mreq_t request;
        int        base;
        request = rc_req_queue.pop_front();
        base = tile_key(int'(request.block), int'(request.tx), int'(request.loop) * RC_UNIT_BEATS);
        for (int beat = 0; beat < RC_UNIT_BEATS; beat++) begin
          tiles[base+beat] = rc_beat_queue.pop_front();
        end
        rc_rsp_queue.push_back(cycle + longint'(rand_range(rc_rsp_lat_min, rc_rsp_lat_max)));
      end
      if (rc_rsp_queue.size() != 0 && rc_rsp_queue[0] <= cycle) begin
        void'(rc_rsp_queue.pop_front());
        rc_wr.rsp_valid <= 1'b1;
      end else begin
        rc_wr.rsp_valid <= 1'b0;
      end
      // Draw no random number for an idle or always ready port, so that the
      // other ports see the same random sequence with or without this one
      rc_wr.req_ready  <= (rc_req_ready_pct >= 100) || chance(rc_req_ready_pct);
      rc_wr.data_ready <= (rc_data_ready_pct >= 100) || chance(rc_data_ready_pct);
    end
  end

  // Tile reads: requests queue up, beats follow in order after the latency
  always @(posedge clk) begin
    bit read_wants;
    bit deliver;
    if (!rst_n) begin
      tile_queue.delete();
      grant_read <= 1'b0;
      tile_beat <= 0;
      tile_rd.req_ready <= 1'b0;
      tile_rd.data_valid <= 1'b0;
      tile_rd.data_last <= 1'b0;
      tile_rd.data_error <= 1'b0;
      tile_rd.data_tag <= '0;
    end else begin
      if (tile_rd.req_valid && tile_rd.req_ready) begin
        tile_req_t request;
        request.block = int'(tile_rd.req.block);
        request.tx = int'(tile_rd.req.tx);
        request.beats = tile_beats(tile_rd.req.slot);
        request.tag = tile_rd.req.tag;
        request.ready_at = cycle + longint'(rand_range(lat_min, lat_max));
        tile_queue.push_back(request);
      end
      tile_rd.req_ready <= chance(tile_ready_pct);

      // Decide who gets the next beat slot when reads and writes share one beat per cycle
      read_wants = (tile_queue.size() != 0) && (tile_queue[0].ready_at <= cycle);
      if (shared_bw) begin
        if (read_wants && dc_wr.data_valid) begin
          deliver = !grant_read;
        end else begin
          deliver = read_wants;
        end
        grant_read <= deliver;
        dc_wr.data_ready <= !deliver;
      end else begin
        deliver = read_wants && chance(100 - tile_gap_pct);
      end

      if (deliver) begin
        int key;
        key = tile_key(tile_queue[0].block, tile_queue[0].tx, tile_beat);
        tile_rd.data_valid <= 1'b1;
        tile_rd.data <= tiles[key];
        tile_rd.data_error <= tile_error.exists(key);
        tile_rd.data_last <= (tile_beat == tile_queue[0].beats - 1);
        tile_rd.data_tag <= tile_queue[0].tag;
        if (tile_beat == tile_queue[0].beats - 1) begin
          tile_beat <= 0;
          void'(tile_queue.pop_front());
        end else begin
          tile_beat <= tile_beat + 1;
        end
      end else begin
        tile_rd.data_valid <= 1'b0;
        tile_rd.data_last <= 1'b0;
        tile_rd.data_error <= 1'b0;
        tile_rd.data <= 'x;
      end
    end
  end

  // Doppler cube writes: pair requests with their beats, answer in order
  always @(posedge clk) begin
    if (!rst_n) begin
      dc_req_queue.delete();
      dc_beat_queue.delete();
      dc_rsp_queue.delete();
      dc_beats_in_unit <= 0;
      dc_wr.req_ready <= 1'b0;
      dc_wr.data_ready <= 1'b0;
      dc_wr.rsp_valid <= 1'b0;
      dc_wr.rsp_error <= 1'b0;
      dc_wr.rsp_tag <= '0;
    end else begin
      if (dc_wr.req_valid && dc_wr.req_ready) dc_req_queue.push_back(dc_wr.req);
      if (dc_wr.data_valid && dc_wr.data_ready) begin
        if (dc_wr.data_last !== (dc_beats_in_unit == DC_UNIT_BEATS - 1))
          fail("cube write beat with a wrong last flag");
        dc_beats_in_unit <= (dc_beats_in_unit + 1) % DC_UNIT_BEATS;
        dc_beat_queue.push_back(dc_wr.data);
      end
      if (dc_req_queue.size() != 0 && dc_beat_queue.size() >= DC_UNIT_BEATS) begin
        dc_unit_t unit;
        rsp_t     response;
        unit.req = dc_req_queue.pop_front();
        for (int beat = 0; beat < DC_UNIT_BEATS; beat++) begin
          unit.data[beat*AXI_DATA_W+:AXI_DATA_W] = dc_beat_queue.pop_front();
        end
        unit.error = write_error.exists(
            cell_key(int'(unit.req.range), int'(unit.req.doppler), int'(unit.req.group)));
        dc_units.push_back(unit);
        response.ready_at = cycle + longint'(rand_range(rsp_lat_min, rsp_lat_max));
        response.error = unit.error;
        dc_rsp_queue.push_back(response);
      end
      if (dc_rsp_queue.size() != 0 && dc_rsp_queue[0].ready_at <= cycle) begin
        rsp_t response;
        response = dc_rsp_queue.pop_front();
        dc_wr.rsp_valid <= 1'b1;
        dc_wr.rsp_error <= response.error;
      end else begin
        dc_wr.rsp_valid <= 1'b0;
        dc_wr.rsp_error <= 1'b0;
      end
      dc_wr.req_ready <= chance(dc_req_ready_pct);
      if (!shared_bw) begin
        dc_wr.data_ready <= chance(dc_data_ready_pct);
      end
    end
  end

endmodule
