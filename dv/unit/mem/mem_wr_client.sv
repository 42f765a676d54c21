// Write client driver and checker

`timescale 1ns / 1ps

module mem_wr_client
  import mrs_pkg::*;
  import mem_tb_pkg::*;
#(
  parameter int ID = 0
) (
  input  logic             clk,
  input  logic             rst_n,
         mrs_cfg_if.unit   cfg,
         mrs_wr_if.client  wr,
  output logic             sig_clear,
  output logic             sig_clear_slot,
  input  logic [SIG_W-1:0] sig_value     [2]
);

  localparam int BEATS = (ID == ID_RING_WRITE) ? 1 : 4;
  localparam bit SIGNED = (ID == ID_RC_WRITE) || (ID == ID_DC_WRITE);

  // The address and format are fixed when the request is taken
  typedef struct {
    mrs_mreq_t req;
    longint    addr;
    bit        bfp;
    beat_t     data[4];
  } xfer_t;

  typedef struct {
    xfer_t x;
    bit    refused;
    bit    failed;
  } pend_t;

  xfer_t     req_q      [$];
  xfer_t     data_q     [$];
  pend_t     pend_q     [$];
  int        beat_index;
  bit        in_reset;
  bit [31:0] exp_crc    [2];
  int        quiet      [2];

  // Owner that the buffer must have for this client
  function automatic bit owns(int slot);
    case (ID)
      ID_RC_WRITE: return cfg.rc_owner[slot] == OWNER_INGEST;
      ID_DC_WRITE: return cfg.dc_owner[slot] == OWNER_DOPPLER;
      default: return 1;
    endcase
  endfunction

  function automatic bit slot_bfp(int slot);
    return (ID != ID_RING_WRITE) && cfg.ctx[slot].cube_bfp;
  endfunction

  function automatic int narrow(int count);
    return (tx_max < count) ? tx_max : count;
  endfunction

  // Draw a transfer on an owned slot, or on any slot when refusals are tested.
  // In BFP the range cube's tx is a slot pair and the Doppler cube's group holds four slots.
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
    case (ID)
      ID_RC_WRITE: begin
        x.req.block = 7'($urandom_range(chance(wide_pct) ? N_BLOCK_MAX - 1 : block_max - 1));
        if (slot_bfp(slot)) begin
          int pairs;
          pairs    = ceil_div(int'(cfg.ctx[slot].n_tx), 2);
          x.req.tx = 4'($urandom_range(chance(wide_pct) ? pairs - 1 : narrow(pairs) - 1));
        end else begin
          x.req.tx = 4'($urandom_range(chance(wide_pct) ? N_TX_MAX - 1 : tx_max - 1));
        end
        x.req.loop = 7'($urandom);
        if (slot_bfp(slot)) begin
          x.req.loop = 7'(int'(x.req.loop) % int'(cfg.ctx[slot].n_loop));
        end
      end
      ID_DC_WRITE: begin
        x.req.range   = 8'($urandom_range(chance(wide_pct) ? N_RANGE_MAX - 1 : range_max - 1));
        x.req.doppler = 7'($urandom_range(chance(wide_pct) ? N_DOPPLER - 1 : doppler_max - 1));
        if (slot_bfp(slot)) begin
          x.req.group = 3'($urandom_range(ceil_div(int'(cfg.ctx[slot].n_tx), 4) - 1));
        end else begin
          x.req.group = 3'($urandom_range(5));
        end
      end
      default: begin
        x.req.entry = 16'($urandom);
      end
    endcase
    for (int i = 0; i < 4; i++) begin
      x.data[i] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end
    return x;
  endfunction

  // Fold a transfer into its slot's expected signature in request order,
  // whether it is refused or fails later
  function automatic void sig_fold(xfer_t x);
    if (!SIGNED) begin
      return;
    end
    for (int i = 0; i < BEATS; i++) begin
      exp_crc[x.req.slot] = crc_beat(exp_crc[x.req.slot], x.data[i]);
    end
  endfunction

  function automatic void add_xfer();
    xfer_t x;
    x = make_xfer();
    req_q.push_back(x);
    data_q.push_back(x);
    sig_fold(x);
  endfunction

  // Transfers of a slot from their draw until their response
  function automatic int alive(int slot);
    int n;
    n = 0;
    foreach (req_q[i]) begin
      n += (int'(req_q[i].req.slot) == slot);
    end
    foreach (pend_q[i]) begin
      n += (int'(pend_q[i].x.req.slot) == slot);
    end
    return n;
  endfunction

  // Compare both slots' signatures once nothing is in flight
  function automatic void check_sig();
    if (!SIGNED) begin
      return;
    end
    for (int s = 0; s < 2; s++) begin
      if (sig_value[s] !== ~exp_crc[s]) begin
        fail($sformatf("client %0d: signature of slot %0d is 0x%08h, expected 0x%08h", ID, s,
                       sig_value[s], ~exp_crc[s]));
      end
    end
    sig_checks++;
  endfunction

  // Place a request in the format of its slot's context
  function automatic xfer_t place(xfer_t x);
    int slot;
    slot  = int'(x.req.slot);
    x.bfp = slot_bfp(slot);
    case (ID)
      ID_RC_WRITE: begin
        if (x.bfp) begin
          x.addr = bfp_rc_unit_addr(slot, int'(x.req.block), int'(x.req.tx), int'(x.req.loop));
        end else begin
          x.addr = rc_unit_addr(slot, int'(x.req.block), int'(x.req.tx), int'(x.req.loop));
        end
      end
      ID_DC_WRITE: begin
        if (x.bfp) begin
          x.addr =
              bfp_dc_unit_addr(slot, int'(x.req.range), int'(x.req.doppler), int'(x.req.group));
        end else begin
          x.addr = dc_unit_addr(slot, int'(x.req.range), int'(x.req.doppler), int'(x.req.group));
        end
      end
      default: begin
        x.addr = ring_addr(int'(x.req.entry));
      end
    endcase
    return x;
  endfunction

  // A write cut by a reset may or may not have reached memory
  function automatic void mark_cut(pend_t p);
    if (p.refused || p.failed) begin
      return;
    end
    for (int i = 0; i < BEATS; i++) begin
      alt_mem[p.x.addr/AXI_BEAT_BYTES+i].push_back(p.x.data[i]);
    end
  endfunction

  function automatic void check_response();
    pend_t p;
    if (pend_q.size() == 0) begin
      fail($sformatf("client %0d: write response with no transfer outstanding", ID));
      return;
    end
    p = pend_q.pop_front();
    if (wr.rsp_tag != p.x.req.tag) begin
      fail($sformatf("client %0d: response tag %0d, expected %0d", ID, wr.rsp_tag, p.x.req.tag));
    end
    if (wr.rsp_error != (p.refused || p.failed)) begin
      fail($sformatf(
           "client %0d: response error %0b for write at 0x%0h, expected %0b",
           ID,
           wr.rsp_error,
           p.x.addr,
           p.refused || p.failed
           ));
    end
    if (p.x.bfp) begin
      if (p.refused) begin
        bfp_refused[ID]++;
      end else begin
        bfp_done[ID]++;
      end
    end
    if (p.refused) begin
      refused_xfers[ID]++;
    end else if (p.failed) begin
      error_xfers[ID]++;
    end else begin
      for (int i = 0; i < BEATS; i++) begin
        exp_mem[p.x.addr/AXI_BEAT_BYTES+i] = p.x.data[i];
      end
    end
    done_xfers[ID]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // Forget everything in flight and offer a fresh request right away
      foreach (pend_q[i]) begin
        mark_cut(pend_q[i]);
      end
      pend_q.delete();
      req_q.delete();
      data_q.delete();
      exp_bursts[ID].delete();
      beat_index = 0;
      exp_crc = '{'1, '1};
      quiet = '{0, 0};
      sig_clear <= 1'b0;
      sig_clear_slot <= 1'b0;
      if (traffic_on && gen_pct[ID] > 0) begin
        add_xfer();
      end
    end else begin
      // Requests taken, with the owner seen in the same cycle
      if (wr.req_valid && wr.req_ready) begin
        pend_t p;
        if (in_reset) begin
          first_cycle_accepts++;
        end
        p.x = place(req_q.pop_front());
        p.refused = !owns(int'(p.x.req.slot));
        p.failed = beat_error(p.x.addr / AXI_BEAT_BYTES);
        pend_q.push_back(p);
        if (p.refused) begin
          refusal_times[cycle] = 1;
        end else begin
          push_bursts(ID, p.x.addr, BEATS);
        end
      end

      // Beats taken
      if (wr.data_valid && wr.data_ready) begin
        beat_index++;
        if (beat_index == BEATS) begin
          void'(data_q.pop_front());
          beat_index = 0;
        end
      end

      // Responses
      if (wr.rsp_valid) begin
        check_response();
      end

      // New transfers
      if (traffic_on && (req_q.size() + pend_q.size() < max_inflight[ID]) && chance(
              gen_pct[ID]
          )) begin
        add_xfer();
      end

      // Clear the signature of a slot that has nothing in flight, often
      // while the other slot is busy
      sig_clear <= 1'b0;
      if (SIGNED && traffic_on && sig_clear_pct > 0 && chance(sig_clear_pct)) begin
        int slot;
        slot = int'($urandom_range(1));
        if (alive(slot) == 0) begin
          sig_clear      <= 1'b1;
          sig_clear_slot <= slot[0];
          exp_crc[slot] = '1;
          quiet[slot]   = -1;
          sig_clears[ID][slot]++;
          if (alive(1 - slot) != 0) begin
            sig_interleaved[ID]++;
          end
        end
      end

      // Compare a slot's signature once it has been quiet for four cycles,
      // which covers the last beat's way through the signature pipeline
      for (int s = 0; s < 2; s++) begin
        quiet[s] = (alive(s) == 0) ? quiet[s] + 1 : 0;
        if (SIGNED && quiet[s] == 4) begin
          if (sig_value[s] !== ~exp_crc[s]) begin
            fail($sformatf("client %0d: signature of slot %0d is 0x%08h, expected 0x%08h", ID, s,
                           sig_value[s], ~exp_crc[s]));
          end
          sig_checks++;
        end
      end
    end

    // Hold requests and beats until taken, and show fresh ones during a reset
    if (!rst_n || !(wr.req_valid && !wr.req_ready)) begin
      wr.req_valid <= (req_q.size() > 0) && (!rst_n || chance(90));
      wr.req       <= (req_q.size() > 0) ? req_q[0].req : '0;
    end
    if (!rst_n || !(wr.data_valid && !wr.data_ready)) begin
      wr.data_valid <= (data_q.size() > 0) && chance(data_pct[ID]);
      wr.data       <= (data_q.size() > 0) ? data_q[0].data[beat_index] : '0;
      wr.data_last  <= (beat_index == BEATS - 1);
    end

    in_reset = !rst_n;
    inflight[ID] = req_q.size() + data_q.size() + pend_q.size();
    pending_format[ID] = '{0, 0};
    foreach (pend_q[i]) begin
      pending_format[ID][pend_q[i].x.bfp]++;
    end
  end

endmodule
