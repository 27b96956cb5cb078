// Registered lowest-index pick from a wide request vector, found in groups of sixteen.
module mm_alloc_pick #(
    parameter  int unsigned WIDTH   = 256,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  WIDTH-1:0] request,
    output logic               pick_valid,
    output logic [INDEX_W-1:0] pick_index
);

  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = WIDTH / GROUP;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned MEMBER_W = 4;

  if (WIDTH % GROUP != 0 || WIDTH < 2 * GROUP || INDEX_W != GROUP_W + MEMBER_W) begin : g_bad_width
    $error("mm_alloc_pick needs a power-of-two WIDTH of at least 32");
  end

  logic                pick_valid_q;
  logic [ INDEX_W-1:0] pick_index_q;
  logic [   WIDTH-1:0] masked;
  logic [  GROUPS-1:0] group_any;
  logic                group_found;
  logic [ GROUP_W-1:0] group_index;
  logic [   GROUP-1:0] member_request;
  logic [MEMBER_W-1:0] member_index;

  // The presented index is masked because its owner may take it in this cycle, and the vector
  // only shows the take one cycle later.
  always_comb begin
    masked = request;
    if (pick_valid_q) begin
      masked[pick_index_q] = 1'b0;
    end
  end

  // FIRST NON-EMPTY GROUP
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |masked[group*GROUP+:GROUP];
    end
  end

  always_comb begin
    group_found = 1'b0;
    group_index = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        group_found = 1'b1;
        group_index = GROUP_W'(group);
      end
    end
  end

  // FIRST MEMBER OF THAT GROUP
  assign member_request = masked[group_index*GROUP+:GROUP];

  always_comb begin
    member_index = '0;
    for (int member = GROUP - 1; member >= 0; member--) begin
      if (member_request[member]) begin
        member_index = MEMBER_W'(member);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= group_found;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_index_q <= '0;
    end else if (group_found) begin
      pick_index_q <= {group_index, member_index};
    end
  end

  assign pick_valid = pick_valid_q;
  assign pick_index = pick_index_q;

endmodule
