// Stand-ins for the line conditioning of the ownership proof

// Jobs taken and halves released whenever the harness inputs say so. The
// values come from the harness by name, because read_slang ties a wire with
// the anyseq attribute to x
module mrs_ingest_cond
  import mrs_pkg::*;
  import mrs_ingest_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Jobs from the capture side
  input  logic                  job_valid,
  output logic                  job_ready,
  input  job_t                  job,
  input  logic [N_SAMP_MAX-1:0] line_flags   [2],
  output logic                  release_valid,
  output logic                  release_half,

  // Line buffer read port
  output logic                   buf_re,
  output logic [ BUF_ADDR_W-1:0] buf_raddr,
  input  logic [AXIS_DATA_W-1:0] buf_rdata,

  // Conditioned samples
  mrs_hs_if.source smp,

  // Events
  output logic evt_interference,
  output logic evt_line_done
);

  assign job_ready        = own_formal.job_ready_choice;
  assign release_valid    = own_formal.release_choice;
  assign release_half     = own_formal.release_half_choice;
  assign buf_re           = 1'b0;
  assign buf_raddr        = '0;
  assign smp.valid        = 1'b0;
  assign smp.data         = '0;
  assign evt_interference = 1'b0;
  assign evt_line_done    = 1'b0;

endmodule

// Line buffer without contents, as only the stand-in above could read it
module mrs_ram_1r1w #(
  parameter  int unsigned DEPTH  = 256,
  parameter  int unsigned WIDTH  = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              we,
  input  logic [ADDR_W-1:0] waddr,
  input  logic [ WIDTH-1:0] wdata,
  input  logic              re,
  input  logic [ADDR_W-1:0] raddr,
  output logic [ WIDTH-1:0] rdata
);

  assign rdata = '0;

endmodule
