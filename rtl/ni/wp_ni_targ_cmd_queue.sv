// Target command queue: reads issued in urgency order, answers in arrival order

module wp_ni_targ_cmd_queue
  import wp_pkg::*;
  import wp_ni_targ_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic answer_mode,

    // Requests from the head decode
    input  logic push_valid,
    output logic push_ready,
    input  req_t push_req,

    // Request served next, and whether it must be answered
    output logic pop_valid,
    output req_t pop_req,
    output logic pop_answer,
    input  logic pop_ready
);

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] answer_q;
  logic [DEPTH-1:0][DEPTH-1:0] older_q;
  logic [DEPTH-1:0][DEPTH-1:0] blocker_q;
  req_t req_q[DEPTH];

  logic [IDX_W-1:0] free_index;
  logic [DEPTH-1:0] push_onehot;
  logic [DEPTH-1:0] pop_onehot;
  logic [DEPTH-1:0] to_issue;
  logic [DEPTH-1:0] eligible;
  logic [DEPTH-1:0] oldest;
  logic [DEPTH-1:0] pick;
  logic [DEPTH-1:0] serve;
  logic [DEPTH-1:0] same_id;
  logic serve_oldest;
  logic push_answer;
  logic push;
  logic pop;

  // Find a free entry
  always_comb begin
    free_index = '0;
    push_ready = 1'b0;
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        free_index = IDX_W'(entry);
        push_ready = 1'b1;
      end
    end
  end

  assign push = push_valid && push_ready;

  // A write carries no data, and a request taken in answer mode must be answered even after the
  // mode ends, so both are marked to answer at push
  assign push_answer = push_req.rsp.write || answer_mode;

  // Classify entries: a read to issue waits for every older read to issue of its AXI ID
  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      to_issue[entry] = valid_q[entry] && !answer_q[entry];
      eligible[entry] = to_issue[entry] && (blocker_q[entry] == '0);
      same_id[entry] = to_issue[entry] && !push_answer && (req_q[entry].ax.id == push_req.ax.id);
      push_onehot[entry] = push && (free_index == IDX_W'(entry));
    end
  end

  // Rank entries: oldest overall, and the most urgent eligible read, oldest among equals
  always_comb begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      oldest[entry] = valid_q[entry];
      pick[entry]   = eligible[entry];
      for (int unsigned other = 0; other < DEPTH; other++) begin
        if (other != entry) begin
          if (valid_q[other] && older_q[other][entry]) oldest[entry] = 1'b0;
          if (eligible[other] &&
              ((req_q[other].rsp.urgency > req_q[entry].rsp.urgency) ||
               ((req_q[other].rsp.urgency == req_q[entry].rsp.urgency) &&
                older_q[other][entry]))) begin
            pick[entry] = 1'b0;
          end
        end
      end
    end
  end

  // Answer in arrival order, issue reads by urgency
  assign serve_oldest = answer_mode || ((oldest & answer_q) != '0);
  assign serve = serve_oldest ? oldest : pick;
  assign pop_valid = (valid_q != '0);
  assign pop_answer = (serve & answer_q) != '0;
  assign pop = pop_valid && pop_ready;
  assign pop_onehot = serve & {DEPTH{pop}};

  always_comb begin
    pop_req = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (serve[entry]) pop_req = pop_req | req_q[entry];
    end
  end

  // Entry state
  always_ff @(posedge clk_noc or negedge rst_noc_n) begin
    if (!rst_noc_n) begin
      valid_q   <= '0;
      answer_q  <= '0;
      older_q   <= '0;
      blocker_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        if (push_onehot[entry]) begin
          valid_q[entry]   <= 1'b1;
          answer_q[entry]  <= push_answer;
          blocker_q[entry] <= same_id & ~pop_onehot;
          for (int unsigned other = 0; other < DEPTH; other++) begin
            older_q[entry][other] <= 1'b0;
            older_q[other][entry] <= valid_q[other] && !pop_onehot[other];
          end
        end else if (pop_onehot[entry]) begin
          valid_q[entry] <= 1'b0;
        end
        for (int unsigned other = 0; other < DEPTH; other++) begin
          if (pop_onehot[other] && !push_onehot[entry]) blocker_q[entry][other] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_noc) begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (push_onehot[entry]) req_q[entry] <= push_req;
    end
  end

endmodule
