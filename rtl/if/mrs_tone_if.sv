// Tone generator and ingest

interface mrs_tone_if;
  import mrs_pkg::*;

  // Generated frame, started once it is admitted; the beats carry zero samples
  logic           gen_start;
  logic           gen_slot;
  logic           gen_valid;
  logic           gen_ready;
  mrs_tuser_t     gen_user;
  logic           gen_last;

  // Tone and noise of one beat of a frame with the tone on. The sums of a
  // request come back exactly TONE_LATENCY cycles after it, and are taken then
  logic           req_valid;
  mrs_tone_req_t  req;
  logic           sum_valid;
  mrs_tone_pair_t sum;

  modport tone(
      input gen_start,
      input gen_slot,
      output gen_valid,
      input gen_ready,
      output gen_user,
      output gen_last,
      input req_valid,
      input req,
      output sum_valid,
      output sum
  );
  modport ingest(
      output gen_start,
      output gen_slot,
      input gen_valid,
      output gen_ready,
      input gen_user,
      input gen_last,
      output req_valid,
      output req,
      input sum_valid,
      input sum
  );
  modport monitor(
      input gen_start,
      input gen_slot,
      input gen_valid,
      input gen_ready,
      input gen_user,
      input gen_last,
      input req_valid,
      input req,
      input sum_valid,
      input sum
  );

endinterface
