// Velocity disambiguation unit

module mrs_vel
  import mrs_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
        mrs_cfg_if.unit      cfg,
        mrs_stage_if.monitor stage,
        mrs_vel_if.vel       vel
);

  // Answer every request with an unresolved result and every pass at once
  logic pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending         <= 1'b0;
      vel.res_valid   <= 1'b0;
      vel.dilate_done <= 1'b0;
      vel.no_map      <= 1'b1;
    end else begin
      pending         <= vel.req_valid && vel.req_ready;
      vel.res_valid   <= pending;
      vel.dilate_done <= vel.cell_valid && vel.cell_data.last;
      vel.no_map      <= 1'b1;
    end
  end

  assign vel.req_ready = rst_n;
  assign vel.res       = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{cfg.ctx[0].vel, stage.start, vel.req, vel.cell_data};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
