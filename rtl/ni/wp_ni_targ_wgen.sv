// Target write beat generator

module wp_ni_targ_wgen
  import wp_pkg::*;
  import wp_ni_targ_pkg::*;
#(
    parameter int unsigned JOB_DEPTH = 4,
    localparam int unsigned JOB_COUNT_W = $clog2(JOB_DEPTH + 1)
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic tile_live,
    input logic answer_all,

    // Jobs in AW order
    input  logic  job_push,
    input  wjob_t job,
    output logic  job_ready,

    // Write slot read port and release, shared by both classes
    output logic    [     SLOT_W-1:0]                  wgen_slot,
    output window_t                                    wgen_flit,
    input  logic    [NUM_CLASSES-1:0][FLIT_DATA_W-1:0] wgen_data,
    input  lanes_t  [NUM_CLASSES-1:0]                  wgen_strb,
    output logic    [NUM_CLASSES-1:0]                  wgen_release_valid,
    output logic    [     SLOT_W-1:0]                  wgen_release_index,

    // W channel
    output logic              ni_tile_w_valid,
    output wp_axi_pkg::w256_t ni_tile_w,
    input  logic              tile_ni_w_ready,

    // No job queued and no beat presented
    output logic idle
);

  logic job_valid;
  wjob_t job_head;
  logic [JOB_COUNT_W-1:0] job_count;
  logic [JOB_COUNT_W-1:0] discard_jobs_q;
  logic [7:0] beat_q;
  chunk_addr_t addr_q;
  logic w_valid_q;
  wp_axi_pkg::w256_t w_q;

  chunk_addr_t beat_addr;
  window_t window0;
  logic load;
  logic last_beat;
  logic discard;

  wp_fifo #(
      .data_t(wjob_t),
      .DEPTH (JOB_DEPTH)
  ) u_job_fifo (
      .clk       (clk_noc),
      .rst_n     (rst_noc_n),
      .flush     (!tile_live),
      .push_valid(job_push),
      .push_ready(job_ready),
      .push_data (job),
      .pop_valid (job_valid),
      .pop_ready (load && last_beat),
      .pop_data  (job_head),
      .count     (job_count)
  );

  // Locate the beat in its slot
  assign beat_addr = (beat_q == '0) ? job_head.addr : addr_q;
  assign window0 = first_window(job_head.addr, job_head.len, job_head.size, job_head.burst);
  assign wgen_slot = job_head.slot;
  assign wgen_flit = beat_flit(
      beat_addr[CHUNK_ADDR_W-1:LANE_W], window0, job_head.burst, beat_q[WINDOW_W-1:0]
  );
  assign last_beat = (beat_q == job_head.len);
  assign load = job_valid && (!w_valid_q || tile_ni_w_ready);

  // Free the slot once its last beat is loaded
  assign wgen_release_valid = {NUM_CLASSES{load && last_beat}} & {job_head.bulk, !job_head.bulk};
  assign wgen_release_index = job_head.slot;

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      beat_q <= '0;
      addr_q <= '0;
      w_valid_q <= 1'b0;
    end else if (!tile_live) begin
      beat_q <= '0;
      w_valid_q <= 1'b0;
    end else begin
      if (load) begin
        beat_q <= last_beat ? '0 : beat_q + 1'b1;
        addr_q <= next_addr(beat_addr, job_head.len, job_head.size, job_head.burst);
        w_valid_q <= 1'b1;
      end else if (tile_ni_w_ready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  // Every job queued while the fence is up belongs to a write already answered with SLVERR.
  // Its remaining beats still go out, because the AW was issued, but without strobes.
  assign discard = answer_all || (discard_jobs_q != '0);

  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      discard_jobs_q <= '0;
    end else if (!tile_live) begin
      discard_jobs_q <= '0;
    end else if (answer_all) begin
      discard_jobs_q <= job_count - JOB_COUNT_W'(load && last_beat);
    end else if (load && last_beat && discard_jobs_q != '0) begin
      discard_jobs_q <= discard_jobs_q - 1'b1;
    end
  end

  always_ff @(posedge clk_noc) begin
    if (load) begin
      w_q.data <= wgen_data[job_head.bulk];
      w_q.strb <= discard ? '0 :
          (wgen_strb[job_head.bulk] & beat_lanes(beat_addr[LANE_W-1:0], job_head.size));
      w_q.last <= last_beat;
    end
  end

  assign ni_tile_w_valid = w_valid_q && tile_live;
  assign ni_tile_w = w_q;
  assign idle = !job_valid && !w_valid_q;

endmodule
