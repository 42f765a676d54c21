// One-port RAM wrapper

module mrs_ram_1p #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);

  // Macro kinds: 0 flip-flops, 1 fakeram7_256x32, 2 fakeram_256x64, 3 fakeram_512x8
  function automatic int unsigned macro_words(int unsigned kind);
    return (kind == 3) ? 512 : 256;
  endfunction

  function automatic int unsigned macro_bits(int unsigned kind);
    case (kind)
      1:       return 32;
      2:       return 64;
      default: return 8;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      1:       return 344;
      2:       return 688;
      default: return 172;
    endcase
  endfunction

  // Choose the fewest macros, then the least area. Up to 4,096 bits stay in flip-flops.
  function automatic int unsigned pick_kind(int unsigned depth, int unsigned width);
    int unsigned best;
    int unsigned best_count;
    int unsigned best_area;
    int unsigned count;
    best       = 0;
    best_count = 0;
    best_area  = 0;
    if (depth * width > 4096) begin
      for (int unsigned kind = 1; kind <= 3; kind++) begin
        count = ((depth + macro_words(kind) - 1) / macro_words(kind)) *
                ((width + macro_bits(kind) - 1) / macro_bits(kind));
        if (best == 0 || count < best_count ||
            (count == best_count && count * macro_area(kind) < best_area)) begin
          best       = kind;
          best_count = count;
          best_area  = count * macro_area(kind);
        end
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = pick_kind(DEPTH, WIDTH);

  if (KIND == 0) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_word;

    // Read zeros past the last word
    mrs_ram_pad_read #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_read (
      .mem (mem),
      .addr(addr),
      .word(read_word)
    );

    // Read or write, one access per cycle, read data after one cycle
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= read_word;
        end
      end
    end

  end else begin : g_macros

    localparam int unsigned WORDS = macro_words(KIND);
    localparam int unsigned BITS = macro_bits(KIND);
    localparam int unsigned WORD_W = $clog2(WORDS);
    localparam int unsigned BANKS = (DEPTH + WORDS - 1) / WORDS;
    localparam int unsigned SLICES = (WIDTH + BITS - 1) / BITS;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned SELECTS = (BANKS > 1) ? 2 ** BANK_W : 1;

    logic [     WORD_W-1:0] word;
    logic [     BANK_W-1:0] bank;
    logic [SLICES*BITS-1:0] padded;
    logic [SLICES*BITS-1:0] bank_rdata[SELECTS];
    // The padding bits of the last slice are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SLICES*BITS-1:0] fresh;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                   read_q;
    logic [      WIDTH-1:0] hold_q;

    // Split the address into bank and word
    assign word   = WORD_W'(addr);
    assign bank   = BANK_W'(addr / WORDS);
    assign padded = (SLICES * BITS)'(wdata);

    // Macros: banks in depth, slices in width
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic select;

      assign select = en && (bank == BANK_W'(b));

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        if (KIND == 1) begin : g_256x32
          fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(word),
            .wd_in  (padded[s*BITS+:BITS]),
            .rd_out (bank_rdata[b][s*BITS+:BITS])
          );
        end else if (KIND == 2) begin : g_256x64
          fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(word),
            .wd_in  (padded[s*BITS+:BITS]),
            .rd_out (bank_rdata[b][s*BITS+:BITS])
          );
        end else begin : g_512x8
          fakeram_512x8 u_macro (
            .clk    (clk),
            .ce_in  (select),
            .we_in  (we),
            .addr_in(word),
            .wd_in  (padded[s*BITS+:BITS]),
            .rd_out (bank_rdata[b][s*BITS+:BITS])
          );
        end
      end
    end

    // Read zeros past the last bank, so that the select never leaves the array
    for (genvar b = BANKS; b < SELECTS; b++) begin : g_spare
      assign bank_rdata[b] = '0;
    end

    // Select the bank of the last read
    if (BANKS > 1) begin : g_select
      logic [BANK_W-1:0] bank_q;

      always_ff @(posedge clk) begin
        if (en && !we) begin
          bank_q <= bank;
        end
      end

      assign fresh = bank_rdata[bank_q];
    end else begin : g_single
      assign fresh = bank_rdata[0];
    end

    // Hold the last word read, because a macro output is not specified after a write
    // or an idle cycle
    always_ff @(posedge clk) begin
      read_q <= en && !we;
      hold_q <= rdata;
    end

    assign rdata = read_q ? WIDTH'(fresh) : hold_q;

  end

endmodule
