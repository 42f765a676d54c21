// Control register file

module mrs_ctrl_regs
  import mrs_pkg::*;
  import mrs_ctrl_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
        mrs_apb_if.slave apb,
        mrs_tbl_if.ctrl  tbl,

  // Sequencer and writer state
  input logic               admit,
  input logic               admit_generated,
  input logic [        1:0] set_in_use,
  input logic               angle_busy,
  input logic [       31:0] status_flags,
  input logic [FRAME_W-1:0] frame_next,
  input logic [       31:0] ring_head,

  // Event status and counters
  input  logic [  IRQ_W-1:0]            irq_status,
  input  logic [  ERR_W-1:0]            err_status,
  input  logic [   N_RX-1:0]            clip_flags,
  input  logic [CNT_NUM-1:0][CNT_W-1:0] counters,
  input  mrs_stt_status_t               stt_status,
  input  logic [SIG_NUM-1:0][SIG_W-1:0] stt_sig,
  output logic [  IRQ_W-1:0]            irq_clear,
  output logic [  ERR_W-1:0]            err_clear,
  output logic [   N_RX-1:0]            clip_clear,
  output logic [  IRQ_W-1:0]            irq_enable_next,

  // Configuration
  output mrs_cfg_t                              pending,
  output logic                                  armed,
  output logic                                  configured,
  output logic                                  angle_hold,
  output logic                                  gen_pending,
  output logic     [AXI_ADDR_W-1:RING_BASE_LSB] ring_base,
  output logic     [                       4:0] ring_size_log,
  output logic     [                      31:0] ring_tail,
  output logic     [                      15:0] coal_count,
  output logic     [                      23:0] coal_timeout
);

  // Large-table lengths, 256 vectors x 16 bit planes x 2 halves of direction
  // bits, and 32,768 pair entries of two words
  localparam int unsigned DIRECTION_WORDS = 8_192;
  localparam int unsigned PAIR_WORDS = 65_536;

  localparam logic [4:0] RING_SIZE_RESET = 5'(RING_SIZE_LOG_MIN);

  // Length of a table in words, zero for an unknown ID
  function automatic logic [TBL_WORDS_W-1:0] table_words(input logic [TBL_ID_W-1:0] id);
    case (id)
      TBL_RANGE_WINDOW:   return TBL_WORDS_W'(RANGE_WINDOW_WORDS);
      TBL_DOPPLER_WINDOW: return TBL_WORDS_W'(DOPPLER_WINDOW_WORDS);
      TBL_PHASE_STEP:     return TBL_WORDS_W'(PHASE_STEP_WORDS);
      TBL_CHANNEL_MAP:    return TBL_WORDS_W'(CHANNEL_MAP_WORDS);
      TBL_CALIBRATION:    return TBL_WORDS_W'(CALIBRATION_WORDS);
      TBL_DIRECTION:      return TBL_WORDS_W'(DIRECTION_WORDS);
      TBL_PAIR:           return TBL_WORDS_W'(PAIR_WORDS);
      TBL_EL_DIRECTION:   return TBL_WORDS_W'(EL_DIRECTION_WORDS);
      TBL_EL_PAIR:        return TBL_WORDS_W'(EL_PAIR_WORDS);
      TBL_TONE_WEIGHT:    return TBL_WORDS_W'(TONE_WEIGHT_WORDS);
      default:            return '0;
    endcase
  endfunction

  // Address classes that the write checks need
  typedef struct packed {
    logic mapped;
    logic read_only;
    logic in_pending;
    logic ring_setup;
  } access_kind_t;

  // Classify a word address
  function automatic access_kind_t classify(input mrs_reg_addr_t word);
    access_kind_t kind;
    kind = '0;
    kind.mapped = 1'b1;
    kind.in_pending = ((word >= REG_N_TX) && (word <= REG_DMLE_TAU2)) ||
                      ((word >= REG_TONE_CTRL) && (word <= REG_SIG_REC_EXPECT)) ||
                      ((word >= REG_VEL_CTRL) && (word <= REG_VEL_WEAK));
    kind.ring_setup = (word == REG_RING_BASE_LO) || (word == REG_RING_BASE_HI) ||
                      (word == REG_RING_SIZE);
    case (word)
      REG_ID, REG_STATUS, REG_FRAME_NEXT, REG_RING_HEAD, REG_CNT_FORMAT_ERRORS, REG_STT_STATUS,
          REG_STT_SIG_RC, REG_STT_SIG_DC, REG_STT_SIG_REC: begin
        kind.read_only = 1'b1;
      end
      REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_STATUS, REG_COAL_COUNT,
          REG_COAL_TIMEOUT, REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE, REG_RING_TAIL,
          REG_TBL_SEL, REG_TBL_INDEX, REG_TBL_DATA, REG_CLIP_FLAGS:
      ;
      default: begin
        if (word >= REG_CNT_FIRST && word < REG_CNT_FIRST + REG_ADDR_W'(CNT_RUN)) begin
          kind.read_only = 1'b1;
        end else if (!kind.in_pending) begin
          kind.mapped = 1'b0;
        end
      end
    endcase
    return kind;
  endfunction

  // Stored registers
  logic                                       armed_q;
  logic                                       configured_q;
  logic                                       angle_hold_q;
  logic                                       gen_pending_q;
  logic          [                 IRQ_W-1:0] irq_enable_q;
  logic          [                      15:0] coal_count_q;
  logic          [                      23:0] coal_timeout_q;
  logic          [AXI_ADDR_W-1:RING_BASE_LSB] ring_base_q;
  logic          [                       4:0] ring_size_q;
  logic          [                      31:0] ring_tail_q;
  logic          [              TBL_ID_W-1:0] tbl_id_q;
  logic                                       tbl_set_q;
  logic          [           TBL_INDEX_W-1:0] tbl_index_q;

  // Registered response
  logic                                       pready_q;
  logic                                       pslverr_q;
  logic          [                      31:0] prdata_q;

  // Request copy
  mrs_reg_addr_t                              addr_q;
  access_kind_t                               kind_q;
  logic                                       pwrite_q;
  logic          [                      31:0] pwdata_q;
  logic          [                       3:0] pstrb_q;

  // Access decode
  mrs_reg_addr_t                              addr;
  logic          [           CNT_INDEX_W-1:0] counter_index;
  logic          [                 CNT_W-1:0] counter_view;
  logic                                       decide;
  logic                                       write;
  logic          [                      31:0] byte_mask;
  logic          [                      31:0] read_view;
  logic          [                      31:0] pending_view;
  logic          [                      31:0] merged;
  logic                                       commit;
  logic                                       selftest;
  logic                                       set_ok;
  logic          [                       4:0] ring_size_merged;
  logic                                       ring_size_ok;
  logic                                       table_large;
  logic                                       table_refused;
  logic                                       refused;
  logic                                       write_ok;

  // Copy the request in every cycle with PSEL high. The copy has no reset
  // because a setup cycle in reset must still reach the first cycle after it.
  always_ff @(posedge clk) begin
    if (apb.psel) begin
      addr_q   <= apb.paddr[APB_ADDR_W-1:2];
      kind_q   <= classify(apb.paddr[APB_ADDR_W-1:2]);
      pwrite_q <= apb.pwrite;
      pwdata_q <= apb.pwdata;
      pstrb_q  <= apb.pstrb;
    end
  end

  assign addr = addr_q;
  assign counter_index = CNT_INDEX_W'(addr - REG_CNT_FIRST);

  // Decide each transfer in its first access cycle and answer in the second
  assign decide = apb.psel && apb.penable && !pready_q && rst_n;
  assign write = decide && pwrite_q;
  assign byte_mask = {{8{pstrb_q[3]}}, {8{pstrb_q[2]}}, {8{pstrb_q[1]}}, {8{pstrb_q[0]}}};

  // Select the addressed counter, zero beyond the last one
  always_comb begin
    counter_view = '0;
    for (int c = 0; c < CNT_RUN; c++) begin
      if (counter_index == CNT_INDEX_W'(c)) begin
        counter_view = counters[c];
      end
    end
  end

  // Read view of the addressed register
  always_comb begin
    read_view = '0;
    case (addr)
      REG_ID:                read_view = BLOCK_ID;
      REG_CTRL: begin
        read_view[CTRL_ANGLE_HOLD] = angle_hold_q;
        read_view[CTRL_SELFTEST]   = gen_pending_q;
      end
      REG_STATUS: begin
        read_view                = status_flags;
        read_view[ST_CONFIGURED] = configured_q;
        read_view[ST_ARMED]      = armed_q;
      end
      REG_IRQ_STATUS:        read_view[IRQ_W-1:0] = irq_status;
      REG_IRQ_ENABLE:        read_view[IRQ_W-1:0] = irq_enable_q;
      REG_ERR_STATUS:        read_view[ERR_W-1:0] = err_status;
      REG_FRAME_NEXT:        read_view[FRAME_W-1:0] = frame_next;
      REG_COAL_COUNT:        read_view[15:0] = coal_count_q;
      REG_COAL_TIMEOUT:      read_view[23:0] = coal_timeout_q;
      REG_RING_BASE_LO:      read_view[31:RING_BASE_LSB] = ring_base_q[31:RING_BASE_LSB];
      REG_RING_BASE_HI:      read_view[AXI_ADDR_W-33:0] = ring_base_q[AXI_ADDR_W-1:32];
      REG_RING_SIZE:         read_view[4:0] = ring_size_q;
      REG_RING_HEAD:         read_view = ring_head;
      REG_RING_TAIL:         read_view = ring_tail_q;
      REG_TBL_SEL: begin
        read_view[TBL_ID_W-1:0] = tbl_id_q;
        read_view[TBL_SEL_SET]  = tbl_set_q;
      end
      REG_TBL_INDEX:         read_view[TBL_INDEX_W-1:0] = tbl_index_q;
      REG_TBL_DATA:          read_view = '0;
      REG_CLIP_FLAGS:        read_view[N_RX-1:0] = clip_flags;
      REG_CNT_FORMAT_ERRORS: read_view = counters[CNT_FORMAT_ERRORS];
      REG_STT_STATUS:        read_view = stt_status;
      REG_STT_SIG_RC:        read_view = stt_sig[SIG_RC];
      REG_STT_SIG_DC:        read_view = stt_sig[SIG_DC];
      REG_STT_SIG_REC:       read_view = stt_sig[SIG_REC];
      default: begin
        if (addr >= REG_CNT_FIRST && addr < REG_CNT_FIRST + REG_ADDR_W'(CNT_RUN)) begin
          read_view = counter_view;
        end else begin
          read_view = pending_view;
        end
      end
    endcase
  end

  // Merge the written bytes into the read view
  assign merged = (read_view & ~byte_mask) | (pwdata_q & byte_mask);

  // Write checks. COMMIT reads as zero and RING_SIZE as its register, so both
  // are merged here without the read view, which keeps the ring head pin and
  // the counter reads off the path to the write enables.
  assign commit = (addr == REG_CTRL) && byte_mask[CTRL_COMMIT] && pwdata_q[CTRL_COMMIT];
  assign selftest = (addr == REG_CTRL) && byte_mask[CTRL_SELFTEST] && pwdata_q[CTRL_SELFTEST];
  assign ring_size_merged = (ring_size_q & ~byte_mask[4:0]) | (pwdata_q[4:0] & byte_mask[4:0]);
  assign ring_size_ok = (ring_size_merged >= 5'(RING_SIZE_LOG_MIN)) &&
                        (ring_size_merged <= 5'(RING_SIZE_LOG_MAX));

  // Pending set and its commit checks
  mrs_ctrl_pending u_pending (
    .clk      (clk),
    .rst_n    (rst_n),
    .write    (write_ok),
    .addr     (addr),
    .merged   (merged),
    .read_view(pending_view),
    .set_ok   (set_ok),
    .pending  (pending)
  );

  // Table writes are judged on the in-use and busy state before this cycle
  assign table_large = (tbl_id_q == TBL_DIRECTION) || (tbl_id_q == TBL_PAIR) ||
                       (tbl_id_q == TBL_EL_DIRECTION) || (tbl_id_q == TBL_EL_PAIR);
  assign table_refused = ({1'b0, tbl_index_q} >= table_words(
    tbl_id_q
  )) || (!table_large && set_in_use[tbl_set_q]) || (table_large && (!angle_hold_q || angle_busy));

  always_comb begin
    refused = 1'b0;
    if (!kind_q.mapped) begin
      refused = 1'b1;
    end else if (pwrite_q) begin
      if (kind_q.read_only) begin
        refused = 1'b1;
      end
      if (kind_q.in_pending && armed_q) begin
        refused = 1'b1;
      end
      if (commit && !armed_q && !set_ok) begin
        refused = 1'b1;
      end
      if (kind_q.ring_setup && configured_q) begin
        refused = 1'b1;
      end
      if ((addr == REG_RING_SIZE) && !ring_size_ok) begin
        refused = 1'b1;
      end
      if ((addr == REG_TBL_DATA) && table_refused) begin
        refused = 1'b1;
      end
    end
  end

  assign write_ok = write && !refused;

  // Register the response, zero outside the cycle that completes a transfer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= decide;
      pslverr_q <= decide && refused;
      prdata_q  <= (decide && !pwrite_q) ? read_view : '0;
    end
  end

  assign apb.pready  = pready_q;
  assign apb.pslverr = pslverr_q;
  assign apb.prdata  = prdata_q;

  // Commit, arm and admission
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q      <= 1'b0;
      configured_q <= 1'b0;
    end else begin
      if (write_ok && commit && !armed_q) begin
        armed_q      <= 1'b1;
        configured_q <= 1'b1;
      end else if (admit) begin
        armed_q <= 1'b0;
      end
    end
  end

  // Live control registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      angle_hold_q   <= 1'b0;
      coal_count_q   <= '0;
      coal_timeout_q <= '0;
      ring_base_q    <= '0;
      ring_size_q    <= RING_SIZE_RESET;
      ring_tail_q    <= '0;
      tbl_id_q       <= '0;
      tbl_set_q      <= 1'b0;
      tbl_index_q    <= '0;
    end else if (write_ok) begin
      case (addr)
        REG_CTRL:         angle_hold_q <= merged[CTRL_ANGLE_HOLD];
        REG_COAL_COUNT:   coal_count_q <= merged[15:0];
        REG_COAL_TIMEOUT: coal_timeout_q <= merged[23:0];
        REG_RING_BASE_LO: ring_base_q[31:RING_BASE_LSB] <= merged[31:RING_BASE_LSB];
        REG_RING_BASE_HI: ring_base_q[AXI_ADDR_W-1:32] <= merged[AXI_ADDR_W-33:0];
        REG_RING_SIZE:    ring_size_q <= merged[4:0];
        REG_RING_TAIL:    ring_tail_q <= merged;
        REG_TBL_SEL: begin
          tbl_id_q  <= merged[TBL_ID_W-1:0];
          tbl_set_q <= merged[TBL_SEL_SET];
        end
        REG_TBL_INDEX:    tbl_index_q <= merged[TBL_INDEX_W-1:0];
        REG_TBL_DATA:     tbl_index_q <= tbl_index_q + 1'b1;
        default:          ;
      endcase
    end
  end

  // Self-test request, pending until the generated frame's admission. A
  // request decided in the cycle of that admission finds the bit set and is
  // dropped with it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_pending_q <= 1'b0;
    end else if (admit_generated) begin
      gen_pending_q <= 1'b0;
    end else if (write_ok && selftest) begin
      gen_pending_q <= 1'b1;
    end
  end

  // Table write port, one cycle after the decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl.wr <= 1'b0;
    end else begin
      tbl.wr <= write_ok && (addr == REG_TBL_DATA);
    end
  end

  always_ff @(posedge clk) begin
    if (write_ok && (addr == REG_TBL_DATA)) begin
      tbl.id    <= tbl_id_q;
      tbl.set   <= tbl_set_q;
      tbl.index <= tbl_index_q;
      tbl.data  <= merged;
    end
  end

  // Interrupt enable and write-one-to-clear strobes. These registers never
  // refuse a write, so their strobes skip the refusal and read-view logic to
  // keep the path from the port to the interrupt line short.
  assign irq_enable_next = (write && (addr == REG_IRQ_ENABLE)) ?
      (irq_enable_q & ~byte_mask[IRQ_W-1:0]) | (pwdata_q[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]) :
      irq_enable_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else begin
      irq_enable_q <= irq_enable_next;
    end
  end

  always_comb begin
    irq_clear  = '0;
    err_clear  = '0;
    clip_clear = '0;
    if (write) begin
      case (addr)
        REG_IRQ_STATUS: irq_clear = pwdata_q[IRQ_W-1:0] & byte_mask[IRQ_W-1:0];
        REG_ERR_STATUS: err_clear = pwdata_q[ERR_W-1:0] & byte_mask[ERR_W-1:0];
        REG_CLIP_FLAGS: clip_clear = pwdata_q[N_RX-1:0] & byte_mask[N_RX-1:0];
        default: ;
      endcase
    end
  end

  // Outputs
  assign armed = armed_q;
  assign configured = configured_q;
  assign angle_hold = angle_hold_q;
  assign gen_pending = gen_pending_q;
  assign ring_base = ring_base_q;
  assign ring_size_log = ring_size_q;
  assign ring_tail = ring_tail_q;
  assign coal_count = coal_count_q;
  assign coal_timeout = coal_timeout_q;

  // PPROT and the byte offset are ignored
  logic unused_inputs;
  assign unused_inputs = ^{apb.pprot, apb.paddr[1:0]};

endmodule
