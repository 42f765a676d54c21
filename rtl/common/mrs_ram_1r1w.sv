// One-read one-write RAM wrapper

module mrs_ram_1r1w #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              we,
  input  logic [ADDR_W-1:0] waddr,
  input  logic [WIDTH-1:0]  wdata,
  input  logic              re,
  input  logic [ADDR_W-1:0] raddr,
  output logic [WIDTH-1:0]  rdata
);

  // Arrays over 4,096 bits become fakeregfile_128x64 macros
  if (DEPTH * WIDTH <= 4096) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_word;

    // Write port
    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    // Read zeros past the last word
    mrs_ram_pad_read #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_read (
      .mem (mem),
      .addr(raddr),
      .word(read_word)
    );

    // Read port; a read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= read_word;
      end
    end

  end else begin : g_macros

    localparam int unsigned WORDS = 128;
    localparam int unsigned BITS = 64;
    localparam int unsigned WORD_W = $clog2(WORDS);
    localparam int unsigned BANKS = (DEPTH + WORDS - 1) / WORDS;
    localparam int unsigned SLICES = (WIDTH + BITS - 1) / BITS;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned SELECTS = (BANKS > 1) ? 2 ** BANK_W : 1;

    logic [     WORD_W-1:0] write_word;
    logic [     BANK_W-1:0] write_bank;
    logic [     WORD_W-1:0] read_word;
    logic [     BANK_W-1:0] read_bank;
    logic [SLICES*BITS-1:0] padded;
    logic [SLICES*BITS-1:0] bank_rdata[SELECTS];
    // The padding bits of the last slice are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SLICES*BITS-1:0] fresh;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                   read_q;
    logic [      WIDTH-1:0] hold_q;

    // Split the addresses into bank and word
    assign write_word = WORD_W'(waddr);
    assign write_bank = BANK_W'(waddr / WORDS);
    assign read_word  = WORD_W'(raddr);
    assign read_bank  = BANK_W'(raddr / WORDS);
    assign padded     = (SLICES * BITS)'(wdata);

    // Macros: banks in depth, slices in width, every bit written
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic write_select;
      logic read_select;

      assign write_select = we && (write_bank == BANK_W'(b));
      assign read_select  = re && (read_bank == BANK_W'(b));

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (write_select),
          .waddr_in (write_word),
          .wdata_in (padded[s*BITS+:BITS]),
          .wmask_in ('1),
          .rclk     (clk),
          .ren_in   (read_select),
          .raddr_in (read_word),
          .rdata_out(bank_rdata[b][s*BITS+:BITS])
        );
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
        if (re) begin
          bank_q <= read_bank;
        end
      end

      assign fresh = bank_rdata[bank_q];
    end else begin : g_single
      assign fresh = bank_rdata[0];
    end

    // Hold the last word read, because a macro output is not specified after an idle
    // cycle
    always_ff @(posedge clk) begin
      read_q <= re;
      hold_q <= rdata;
    end

    assign rdata = read_q ? WIDTH'(fresh) : hold_q;

  end

endmodule
