// Read client driver and checker

`timescale 1ns / 1ps

module mem_rd_client
  import mrs_pkg::*;
  import mem_tb_pkg::*;
#(
  parameter int ID = 1
) (
  input logic            clk,
  input logic            rst_n,
        mrs_cfg_if.unit  cfg,
        mrs_rd_if.client rd
);

  localparam int BEATS = (ID == ID_TILE_READ) ? 512 : 24;

  // Address, beats and format are fixed when the request is taken
  typedef struct {
    mrs_mreq_t req;
    longint    addr;
    int        beats;
    bit        bfp;
    int        extent;
  } xfer_t;

  typedef struct {
    xfer_t x;
    bit    refused;
    bit    failed;
  } pend_t;

  xfer_t req_q[$];
  pend_t pend_q[$];
  int    beat_index;
  bit    in_reset;
  bit    beat_failed;

  function automatic bit owns(int slot);
    if (ID == ID_TILE_READ) begin
      return cfg.rc_owner[slot] == OWNER_DOPPLER;
    end
    return cfg.dc_owner[slot] == OWNER_ANGLE;
  endfunction

  function automatic int narrow(int count);
    return (tx_max < count) ? tx_max : count;
  endfunction

  function automatic bit slot_bfp(int slot);
    return cfg.ctx[slot].cube_bfp;
  endfunction

  // Draw a request; in BFP the tile's tx field is a slot pair below ceil(N_tx / 2)
  function automatic xfer_t make_xfer();
    xfer_t x;
    int    slot;
    x.req = '0;
    slot  = int'($urandom_range(1));
    if (!any_slot && !owns(slot)) begin
      slot = 1 - slot;
    end
    x.req.slot = slot[0];
    x.req.tag  = 4'($urandom);
    if (ID == ID_TILE_READ) begin
      x.req.block = 7'($urandom_range(chance(wide_pct) ? N_BLOCK_MAX - 1 : block_max - 1));
      if (slot_bfp(slot)) begin
        int pairs;
        pairs = ceil_div(int'(cfg.ctx[slot].n_tx), 2);
        x.req.tx = 4'($urandom_range(chance(wide_pct) ? pairs - 1 : narrow(pairs) - 1));
      end else begin
        x.req.tx = 4'($urandom_range(chance(wide_pct) ? N_TX_MAX - 1 : tx_max - 1));
      end
    end else begin
      x.req.range   = 8'($urandom_range(chance(wide_pct) ? N_RANGE_MAX - 1 : range_max - 1));
      x.req.doppler = 7'($urandom_range(chance(wide_pct) ? N_DOPPLER - 1 : doppler_max - 1));
    end
    return x;
  endfunction

  // Place a request in the format and geometry of its slot's context
  function automatic xfer_t place(xfer_t x);
    int slot;
    slot  = int'(x.req.slot);
    x.bfp = slot_bfp(slot);
    if (ID == ID_TILE_READ) begin
      x.extent = int'(cfg.ctx[slot].n_loop);
      if (x.bfp) begin
        x.addr  = bfp_tile_addr(slot, int'(x.req.block), int'(x.req.tx));
        x.beats = bfp_tile_beats(x.extent);
      end else begin
        x.addr  = tile_addr(slot, int'(x.req.block), int'(x.req.tx));
        x.beats = BEATS;
      end
    end else begin
      x.extent = int'(cfg.ctx[slot].n_tx);
      if (x.bfp) begin
        x.addr  = bfp_snap_addr(slot, int'(x.req.range), int'(x.req.doppler));
        x.beats = bfp_snap_beats(x.extent);
      end else begin
        x.addr  = snap_addr(slot, int'(x.req.range), int'(x.req.doppler));
        x.beats = BEATS;
      end
    end
    return x;
  endfunction

  // Queue a chosen request after those already drawn
  function automatic void push_req(mrs_mreq_t req);
    xfer_t x;
    x.req = req;
    req_q.push_back(x);
  endfunction

  function automatic void expect_bursts(xfer_t x);
    if (x.bfp && ID == ID_TILE_READ) begin
      push_tile_bursts(ID, x.addr, x.extent);
    end else begin
      push_bursts(ID, x.addr, x.beats);
    end
  endfunction

  // Tally a finished BFP transfer for the coverage checks
  function automatic void count_bfp(pend_t p);
    if (!p.x.bfp) begin
      return;
    end
    if (p.refused) begin
      bfp_refused[ID]++;
      return;
    end
    bfp_done[ID]++;
    if (ID == ID_TILE_READ) begin
      bfp_tile_loops[p.x.extent]++;
    end else begin
      bfp_snap_slots[p.x.extent]++;
      if (crosses_page(p.x.addr, p.x.beats)) begin
        bfp_snap_split[p.x.extent]++;
      end
    end
  endfunction

  // Check one beat against the expected contents and errors
  function automatic void check_beat();
    pend_t  p;
    longint beat_addr;
    bit     want_error;
    if (pend_q.size() == 0) begin
      fail($sformatf("client %0d: read beat with no transfer outstanding", ID));
      return;
    end
    p          = pend_q[0];
    beat_addr  = p.x.addr / AXI_BEAT_BYTES + beat_index;
    want_error = p.refused || beat_error(beat_addr);
    if (rd.data_tag != p.x.req.tag) begin
      fail($sformatf(
           "client %0d: beat %0d tag %0d, expected %0d", ID, beat_index, rd.data_tag, p.x.req.tag));
    end
    if (rd.data_last != (beat_index == p.x.beats - 1)) begin
      fail($sformatf("client %0d: beat %0d last %0b", ID, beat_index, rd.data_last));
    end
    if (rd.data_error != want_error) begin
      fail($sformatf(
           "client %0d: beat %0d at 0x%0h error %0b, expected %0b",
           ID,
           beat_index,
           beat_addr * AXI_BEAT_BYTES,
           rd.data_error,
           want_error
           ));
    end
    if (p.refused && rd.data != '0) begin
      fail($sformatf("client %0d: refused read beat %0d is not zero", ID, beat_index));
    end
    if (!want_error && !allowed(beat_addr, rd.data)) begin
      fail($sformatf(
           "client %0d: beat %0d at 0x%0h data mismatch", ID, beat_index, beat_addr * AXI_BEAT_BYTES
           ));
    end
    beat_failed |= want_error;
    beat_index++;
    if (beat_index == p.x.beats) begin
      count_bfp(p);
      if (p.refused) begin
        refused_xfers[ID]++;
      end else if (beat_failed) begin
        error_xfers[ID]++;
      end
      done_xfers[ID]++;
      void'(pend_q.pop_front());
      beat_index  = 0;
      beat_failed = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_q.delete();
      req_q.delete();
      exp_bursts[ID].delete();
      beat_index  = 0;
      beat_failed = 0;
      if (traffic_on && gen_pct[ID] > 0) begin
        req_q.push_back(make_xfer());
      end
    end else begin
      if (rd.req_valid && rd.req_ready) begin
        pend_t p;
        if (in_reset) begin
          first_cycle_accepts++;
        end
        p.x = place(req_q.pop_front());
        p.refused = !owns(int'(p.x.req.slot));
        p.failed = 0;
        pend_q.push_back(p);
        if (p.refused) begin
          refusal_times[cycle] = 1;
        end else begin
          expect_bursts(p.x);
        end
      end

      if (rd.data_valid) begin
        check_beat();
      end

      if (traffic_on && (req_q.size() + pend_q.size() < max_inflight[ID]) && chance(
              gen_pct[ID]
          )) begin
        req_q.push_back(make_xfer());
      end
    end

    if (!rst_n || !(rd.req_valid && !rd.req_ready)) begin
      rd.req_valid <= (req_q.size() > 0) && (!rst_n || chance(90));
      rd.req       <= (req_q.size() > 0) ? req_q[0].req : '0;
    end

    in_reset = !rst_n;
    inflight[ID] = req_q.size() + pend_q.size();
    pending_format[ID] = '{0, 0};
    foreach (pend_q[i]) begin
      pending_format[ID][pend_q[i].x.bfp]++;
    end
  end

endmodule
