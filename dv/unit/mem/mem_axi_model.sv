// AXI memory model

`timescale 1ns / 1ps

module mem_axi_model
  import mrs_pkg::*;
  import mem_tb_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
  input logic            axi_rst_n,
        mrs_axi_if.slave axi
);

  typedef struct {
    int     id;
    longint addr;
    int     len;
    int     beat;
    longint due;
  } rd_job_t;

  typedef struct {
    int     id;
    longint addr;
    int     len;
    int     got;
  } wr_job_t;

  typedef struct {
    beat_t                 data;
    logic [AXI_STRB_W-1:0] strb;
    bit                    last;
  } w_beat_t;

  typedef struct {
    int         id;
    logic [1:0] resp;
    longint     due;
  } b_job_t;

  rd_job_t rd_jobs    [$];
  wr_job_t wr_jobs    [$];
  w_beat_t w_early    [$];
  b_job_t  b_jobs     [$];
  int      r_sel = -1;
  int      b_sel = -1;
  longint  cycle = 0;

  // Statistics
  int     reads = 0;
  int     writes = 0;
  int     max_reads = 0;
  int     max_writes = 0;
  longint r_beats = 0;
  longint w_beats = 0;
  bit     r_interleaved = 0;
  int     last_rid = -1;
  bit     last_r_mid = 0;

  // Drain after a block reset
  bit     window = 0;
  bit     old_ar = 0;
  bit     old_aw = 0;
  bit     old_w = 0;
  int     old_ar_id;
  longint old_ar_addr;
  int     old_ar_len;
  int     old_aw_id;
  longint old_aw_addr;
  int     old_aw_len;
  beat_t  old_w_data;
  int     owed = 0;
  int     drains = 0;
  int     held_ar_seen = 0;
  int     held_aw_seen = 0;
  int     held_w_seen = 0;
  int     cut_burst_seen = 0;
  int     fill_beats = 0;

  function automatic void check_form(string kind, longint addr, int len, int size, int burst);
    if (size != $clog2(AXI_BEAT_BYTES) || burst != 1) begin
      fail($sformatf("%s at 0x%0h: size %0d burst %0d", kind, addr, size, burst));
    end
    if ((addr % AXI_BEAT_BYTES) != 0 || (addr % 4096) + longint'(len + 1) * AXI_BEAT_BYTES > 4096)
    begin
      fail($sformatf("%s at 0x%0h len %0d is unaligned or crosses 4 KB", kind, addr, len));
    end
  endfunction

  // Compare an issued burst with the next one its client asked for
  function automatic void check_expected(string kind, int id, longint addr, int len);
    burst_t want;
    if (exp_bursts[id].size() == 0) begin
      fail($sformatf("%s ID %0d at 0x%0h was never requested", kind, id, addr));
      return;
    end
    want = exp_bursts[id].pop_front();
    if (want.addr != addr || want.len != len) begin
      fail($sformatf(
           "%s ID %0d at 0x%0h len %0d, expected 0x%0h len %0d",
           kind,
           id,
           addr,
           len,
           want.addr,
           want.len
           ));
    end
  endfunction

  function automatic int compute_owed();
    int n;
    n = 0;
    foreach (wr_jobs[i]) begin
      n += wr_jobs[i].len + 1 - wr_jobs[i].got;
    end
    n -= w_early.size();
    if (old_aw) begin
      n += old_aw_len + 1;
    end
    return n;
  endfunction

  // Put one W beat into the oldest unfinished burst
  function automatic void apply_beat(w_beat_t w);
    wr_job_t j;
    longint  beat_addr;
    j = wr_jobs[0];
    beat_addr = j.addr / AXI_BEAT_BYTES + j.got;
    if (w.last != (j.got == j.len)) begin
      fail($sformatf(
           "WLAST %0b on beat %0d of a %0d-beat burst at 0x%0h", w.last, j.got, j.len + 1, j.addr));
    end
    if (w.strb == '1 && page_resp(j.addr / 4096) == AXI_RESP_OKAY) begin
      model_mem[beat_addr] = w.data;
    end
    j.got++;
    if (j.got == j.len + 1) begin
      b_jobs.push_back('{id: j.id, resp: page_resp(j.addr / 4096),
                       due: cycle + rand_range(lat_min, lat_max)});
      void'(wr_jobs.pop_front());
    end else begin
      wr_jobs[0] = j;
    end
  endfunction

  // Oldest job of each ID whose latency has passed, one picked at random
  function automatic int pick_read();
    int eligible[$];
    bit seen[int];
    foreach (rd_jobs[i]) begin
      if (!seen.exists(rd_jobs[i].id)) begin
        seen[rd_jobs[i].id] = 1;
        if (rd_jobs[i].due <= cycle) begin
          eligible.push_back(i);
        end
      end
    end
    if (eligible.size() == 0 || !chance(rvalid_pct)) begin
      return -1;
    end
    return eligible[$urandom_range(eligible.size()-1)];
  endfunction

  function automatic int pick_response();
    int eligible[$];
    bit seen[int];
    foreach (b_jobs[i]) begin
      if (!seen.exists(b_jobs[i].id)) begin
        seen[b_jobs[i].id] = 1;
        if (b_jobs[i].due <= cycle) begin
          eligible.push_back(i);
        end
      end
    end
    if (eligible.size() == 0 || !chance(bvalid_pct)) begin
      return -1;
    end
    return eligible[$urandom_range(eligible.size()-1)];
  endfunction

  function automatic void clear();
    rd_jobs.delete();
    wr_jobs.delete();
    w_early.delete();
    b_jobs.delete();
    r_sel  = -1;
    b_sel  = -1;
    reads  = 0;
    writes = 0;
    old_ar = 0;
    old_aw = 0;
    old_w  = 0;
    owed   = 0;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!axi_rst_n) begin
      // The interconnect reset drops every transfer
      clear();
      window = 1;
      axi.arready <= 1'b0;
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.rvalid  <= 1'b0;
      axi.bvalid  <= 1'b0;
    end else begin
      bit starting;
      starting = !rst_n && !window;

      // Block reset: note what was waiting and what is owed
      if (starting) begin
        window = 1;
        drains++;
        old_ar = axi.arvalid && !axi.arready;
        old_aw = axi.awvalid && !axi.awready;
        old_w = axi.wvalid && !axi.wready;
        old_ar_id = int'(axi.arid);
        old_ar_addr = longint'(axi.araddr);
        old_ar_len = int'(axi.arlen);
        old_aw_id = int'(axi.awid);
        old_aw_addr = longint'(axi.awaddr);
        old_aw_len = int'(axi.awlen);
        old_w_data = axi.wdata;
        held_ar_seen += int'(old_ar);
        held_aw_seen += int'(old_aw);
        held_w_seen += int'(old_w);
      end else if (window) begin
        if (axi.arvalid && !old_ar) begin
          fail("read request issued while the guard drains");
        end
        if (axi.awvalid && !old_aw) begin
          fail("write request issued while the guard drains");
        end
      end

      // Read address
      if (axi.arvalid && axi.arready) begin
        check_form("AR", longint'(axi.araddr), int'(axi.arlen), int'(axi.arsize),
                   int'(axi.arburst));
        if (window && !starting) begin
          if (int'(axi.arid) != old_ar_id || longint'(axi.araddr) != old_ar_addr
              || int'(axi.arlen) != old_ar_len) begin
            fail("held read request changed during reset");
          end
          old_ar = 0;
        end else if (!window) begin
          check_expected("AR", int'(axi.arid), longint'(axi.araddr), int'(axi.arlen));
        end
        rd_jobs.push_back('{id: int'(axi.arid), addr: longint'(axi.araddr), len: int'(axi.arlen),
                          beat: 0, due: cycle + rand_range(lat_min, lat_max)});
        reads++;
      end

      // Write address
      if (axi.awvalid && axi.awready) begin
        check_form("AW", longint'(axi.awaddr), int'(axi.awlen), int'(axi.awsize),
                   int'(axi.awburst));
        if (window && !starting) begin
          if (int'(axi.awid) != old_aw_id || longint'(axi.awaddr) != old_aw_addr
              || int'(axi.awlen) != old_aw_len) begin
            fail("held write request changed during reset");
          end
          old_aw = 0;
        end else if (!window) begin
          check_expected("AW", int'(axi.awid), longint'(axi.awaddr), int'(axi.awlen));
        end
        wr_jobs.push_back('{id: int'(axi.awid), addr: longint'(axi.awaddr), len: int'(axi.awlen),
                          got: 0});
        writes++;
        while (w_early.size() > 0 && wr_jobs.size() > 0) begin
          apply_beat(w_early.pop_front());
        end
      end

      // Write data
      if (axi.wvalid && axi.wready) begin
        w_beat_t w;
        w.data = axi.wdata;
        w.strb = axi.wstrb;
        w.last = axi.wlast;
        w_beats++;
        if (window && !starting) begin
          owed--;
          if (owed < 0) begin
            fail("W beat beyond those owed when the block was reset");
          end
          if (old_w) begin
            if (w.data != old_w_data || w.strb != '1) begin
              fail("held W beat changed during reset");
            end
            old_w = 0;
          end else begin
            fill_beats++;
            if (w.strb != '0 || w.data != '0) begin
              fail("owed W beat after reset has strobes or data");
            end
          end
        end else if (w.strb != '1) begin
          fail("W beat without every strobe outside a reset");
        end
        if (wr_jobs.size() > 0) begin
          apply_beat(w);
        end else begin
          w_early.push_back(w);
        end
      end

      // Read data
      if (axi.rvalid && axi.rready) begin
        rd_job_t j;
        j = rd_jobs[r_sel];
        if (last_r_mid && last_rid != j.id) begin
          r_interleaved = 1;
        end
        last_rid   = j.id;
        last_r_mid = (j.beat != j.len);
        r_beats++;
        if (j.beat == j.len) begin
          rd_jobs.delete(r_sel);
          reads--;
        end else begin
          j.beat++;
          rd_jobs[r_sel] = j;
        end
      end

      // Write responses
      if (axi.bvalid && axi.bready) begin
        b_jobs.delete(b_sel);
        writes--;
      end

      if (starting) begin
        owed = compute_owed();
        if (owed > 0 && (wr_jobs.size() > 0 && wr_jobs[0].got > 0 || old_w)) begin
          cut_burst_seen++;
        end
      end

      max_reads  = (reads > max_reads) ? reads : max_reads;
      max_writes = (writes > max_writes) ? writes : max_writes;

      // The drain is over once nothing is owed either way
      if (window && rst_n && reads == 0 && writes == 0 && owed == 0 && !old_ar && !old_aw
          && !old_w) begin
        window = 0;
        reconcile();
      end

      // Next outputs
      axi.arready <= chance(arready_pct);
      axi.awready <= chance(awready_pct);
      axi.wready  <= chance(wready_pct);

      if (!(axi.rvalid && !axi.rready)) begin
        r_sel = pick_read();
        if (r_sel >= 0) begin
          rd_job_t j;
          longint  beat_addr;
          j = rd_jobs[r_sel];
          beat_addr = j.addr / AXI_BEAT_BYTES + j.beat;
          axi.rvalid <= 1'b1;
          axi.rid <= AXI_ID_W'(j.id);
          axi.rresp <= page_resp(j.addr / 4096);
          axi.rdata <= (page_resp(
              j.addr / 4096
          ) == AXI_RESP_OKAY) ? model_read(
              beat_addr
          ) : ~pattern(
              beat_addr
          );
          axi.rlast <= (j.beat == j.len);
        end else begin
          axi.rvalid <= 1'b0;
        end
      end

      if (!(axi.bvalid && !axi.bready)) begin
        b_sel = pick_response();
        if (b_sel >= 0) begin
          axi.bvalid <= 1'b1;
          axi.bid    <= AXI_ID_W'(b_jobs[b_sel].id);
          axi.bresp  <= b_jobs[b_sel].resp;
        end else begin
          axi.bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
