// Ingest internal types

package mrs_ingest_pkg;
  import mrs_pkg::*;

  localparam int unsigned SUM_W = SAMPLE_W + SAMP_IDX_W;
  localparam int unsigned MEAN_W = SUM_W;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned TAPER_W = 4;
  localparam int unsigned BEAT_IDX_W = SAMP_IDX_W - 1;
  localparam int unsigned BUF_ADDR_W = BEAT_IDX_W + 1;

  typedef enum logic {
    JOB_LINE = 1'b0,
    JOB_END  = 1'b1
  } job_kind_e;

  // Work for the conditioning side: a complete line or the end of a frame
  typedef struct packed {
    job_kind_e               kind;
    logic                    half;
    logic [RX_W-1:0]         rx;
    logic [TX_W-1:0]         tx;
    logic [LOOP_W-1:0]       loop;
    logic                    slot;
    logic                    frame_last;
    logic                    aborted;
    logic signed [SUM_W-1:0] sum_i;
    logic signed [SUM_W-1:0] sum_q;
    logic [8:0]              n_samp;
    logic [RECIP_W-1:0]      recip;
    logic [TAPER_W-1:0]      taper;
  } job_t;

  // Entry of the capture pipeline: a beat of a line or an abort marker
  typedef struct packed {
    logic                  valid;
    logic                  is_beat;
    logic                  half;
    logic [BEAT_IDX_W-1:0] index;
    logic                  first;
    logic                  last;
    logic                  frame_last;
    logic [RX_W-1:0]       rx;
    logic [TX_W-1:0]       tx;
    logic [LOOP_W-1:0]     loop;
    logic                  slot;
  } entry_t;

  // A job with its line mean
  typedef struct packed {
    job_t                     job;
    logic signed [MEAN_W-1:0] mean_i;
    logic signed [MEAN_W-1:0] mean_q;
  } line_t;

endpackage
