// Waiter and retry lists of parked map-cache requests, and their replay.
module mm_mshr_waiters
  import mm_pkg::*;
#(
    parameter  int unsigned SET_W  = 12,
    localparam int unsigned NODES  = MM_XLT_CREDITS,
    localparam int unsigned NODE_W = $clog2(NODES),
    localparam int unsigned PARKS  = 16,
    localparam int unsigned PARK_W = $clog2(PARKS)
) (
    input logic clk,
    input logic rst_n,

    output logic init_done,

    // INSERTION
    input logic                 insert_valid,
    input logic                 insert_park,     // retry list rather than a miss entry
    input miss_id_t             insert_miss,
    input logic     [SET_W-1:0] insert_set,
    input logic                 insert_any_set,
    input xlt_req_t             insert_req,

    // RETRY EVENTS
    input logic             unpark_valid,
    input logic [SET_W-1:0] unpark_set,
    input logic             kick_any_set,

    // MISS REPLAY
    input  logic     miss_replay_valid,
    output logic     miss_replay_ready,
    input  miss_id_t miss_replay_id,
    output logic     miss_replay_done,

    // REPLAYS TOWARD THE PIPELINE
    output logic     replay_valid,
    input  logic     replay_ready,
    output xlt_req_t replay_req
);

  localparam int unsigned MISSES = MM_MISSES;

  typedef struct packed {
    xlt_req_t req;
    logic next_valid;
    logic [NODE_W-1:0] next;
  } node_t;

  typedef struct packed {
    logic park;
    logic from_ram;  // next is the head read from the RAM
    miss_id_t miss;
    logic [NODE_W-1:0] node;
    node_t content;
  } stage_t;

  typedef enum logic [1:0] {
    WALK_IDLE = 2'd0,
    WALK_HEAD = 2'd1,
    WALK_DATA = 2'd2,
    WALK_HOLD = 2'd3
  } walk_state_e;

  // node free list
  logic                     sweep_active_q;
  logic        [NODE_W-1:0] sweep_node_q;
  logic                     free_in_valid;
  logic        [NODE_W-1:0] free_in_node;
  logic        [NODE_W-1:0] free_node;
  logic                     free_pop;
  logic                     unused_free_ready;
  logic                     unused_free_valid;

  // list heads
  logic        [MISSES-1:0] miss_head_valid_q;
  logic                     head_rd_en;
  miss_id_t                 head_rd_addr;
  logic        [NODE_W-1:0] head_rd_data;
  logic        [ PARKS-1:0] park_valid_q;
  logic        [ PARKS-1:0] park_ready_q;
  logic        [ SET_W-1:0] park_set_q        [PARKS];
  logic        [NODE_W-1:0] park_head_q       [PARKS];
  logic                     any_head_valid_q;
  logic                     any_ready_q;
  logic        [NODE_W-1:0] any_head_q;

  // insertion
  logic        [ PARKS-1:0] park_match;
  logic                     park_match_any;
  logic        [PARK_W-1:0] park_match_index;
  logic                     park_free_any;
  logic        [PARK_W-1:0] park_free_index;
  logic        [ PARKS-1:0] park_ready_vector;
  logic                     park_ready_any;
  logic        [PARK_W-1:0] park_ready_index;
  logic        [ PARKS-1:0] unused_onehot     [    3];
  logic                     insert_to_any;
  logic                     insert_to_new;
  logic                     insert_to_miss;
  logic                     insert_forward;
  node_t                    insert_node;
  logic                     stage_valid_q;
  stage_t                   stage_q;
  node_t                    stage_node;

  // walker
  walk_state_e              walk_state_q;
  logic                     walk_miss_q;
  logic        [NODE_W-1:0] walk_node_q;
  node_t                    hold_q;
  node_t                    read_data;
  logic                     read_en;
  logic        [NODE_W-1:0] read_node;
  logic                     start_miss;
  logic                     start_park;
  logic                     start_any;
  logic                     replay_accept;
  logic        [NODE_W-1:0] start_head;
  logic                     start_head_valid;

  // NODE FREE LIST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_node_q   <= '0;
    end else if (sweep_active_q) begin
      sweep_node_q <= sweep_node_q + NODE_W'(1);
      if (sweep_node_q == NODE_W'(NODES - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  assign init_done     = !sweep_active_q;
  assign free_in_valid = sweep_active_q || replay_accept;
  assign free_in_node  = sweep_active_q ? sweep_node_q : walk_node_q;
  assign free_pop      = insert_valid;

  mm_mshr_queue #(
      .WIDTH(NODE_W),
      .DEPTH(NODES)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_in_valid),
      .in_ready (unused_free_ready),
      .in_data  (free_in_node),
      .out_valid(unused_free_valid),
      .out_ready(free_pop),
      .out_data (free_node)
  );

  // PARK TABLE SEARCH
  always_comb begin
    for (int park = 0; park < PARKS; park++) begin
      park_match[park]        = park_valid_q[park] && park_set_q[park] == insert_set;
      park_ready_vector[park] = park_valid_q[park] && park_ready_q[park];
    end
  end

  mm_prio_enc #(
      .WIDTH(PARKS)
  ) u_match_enc (
      .request(park_match),
      .valid  (park_match_any),
      .index  (park_match_index),
      .onehot (unused_onehot[0])
  );

  mm_prio_enc #(
      .WIDTH(PARKS)
  ) u_free_enc (
      .request(~park_valid_q),
      .valid  (park_free_any),
      .index  (park_free_index),
      .onehot (unused_onehot[1])
  );

  mm_prio_enc #(
      .WIDTH(PARKS)
  ) u_ready_enc (
      .request(park_ready_vector),
      .valid  (park_ready_any),
      .index  (park_ready_index),
      .onehot (unused_onehot[2])
  );

  // INSERTION AT THE HEAD OF A LIST
  // Lists are pushed at the head, so waiters replay newest first. Requests in flight together
  // have no order between them, so this is allowed.
  assign insert_to_any  = insert_park && (insert_any_set || (!park_match_any && !park_free_any));
  assign insert_to_new  = insert_park && !insert_to_any && !park_match_any;
  assign insert_to_miss = insert_valid && !insert_park;

  // The head of a miss comes from the RAM a cycle later. The insert one cycle ahead writes its head
  // in the same cycle as the read, so a second waiter of that miss takes the node from the stage.
  assign insert_forward = stage_valid_q && !stage_q.park && stage_q.miss == insert_miss;

  always_comb begin
    insert_node     = '0;
    insert_node.req = insert_req;
    if (!insert_park) begin
      insert_node.next_valid = miss_head_valid_q[insert_miss];
      insert_node.next       = stage_q.node;
    end else if (insert_to_any) begin
      insert_node.next_valid = any_head_valid_q;
      insert_node.next       = any_head_q;
    end else if (!insert_to_new) begin
      insert_node.next_valid = 1'b1;
      insert_node.next       = park_head_q[park_match_index];
    end
  end

  // Node write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= insert_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid) begin
      stage_q.park     <= insert_park;
      stage_q.from_ram <= !insert_park && !insert_forward;
      stage_q.miss     <= insert_miss;
      stage_q.node     <= free_node;
      stage_q.content  <= insert_node;
    end
  end

  always_comb begin
    stage_node = stage_q.content;
    if (stage_q.from_ram) begin
      stage_node.next = head_rd_data;
    end
  end

  mm_ram_1r1w #(
      .DEPTH(NODES),
      .WIDTH($bits(node_t))
  ) u_node_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (read_en),
      .rd_addr(read_node),
      .rd_data(read_data),
      .wr_en  (stage_valid_q),
      .wr_addr(stage_q.node),
      .wr_data(stage_node)
  );

  // MISS LIST HEADS
  // An insert owns the read port in its first cycle, and the walker starts a miss in a cycle
  // without one.
  assign head_rd_en   = insert_to_miss || start_miss;
  assign head_rd_addr = insert_to_miss ? insert_miss : miss_replay_id;

  mm_ram_1r1w #(
      .DEPTH(MISSES),
      .WIDTH(NODE_W),
      .MACRO(1'b1)
  ) u_head_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (head_rd_en),
      .rd_addr(head_rd_addr),
      .rd_data(head_rd_data),
      .wr_en  (stage_valid_q && !stage_q.park),
      .wr_addr(stage_q.miss),
      .wr_data(stage_q.node)
  );

  // WALK SELECTION
  // A retry list is not taken in a cycle that inserts, because the insertion could land on it, nor
  // while the node of a retry insert is still being written. A miss starts at least two cycles
  // after its last insertion, because mm_xlt sends the fill acknowledge and the misses from one
  // stage, so the head that the walker reads is already in the RAM.
  assign miss_replay_ready = walk_state_q == WALK_IDLE && !insert_to_miss;
  assign start_miss = walk_state_q == WALK_IDLE && miss_replay_valid && !insert_to_miss;
  assign start_park = walk_state_q == WALK_IDLE && !miss_replay_valid && !insert_valid &&
      !(stage_valid_q && stage_q.park) && park_ready_any;
  assign start_any = walk_state_q == WALK_IDLE && !miss_replay_valid && !insert_valid &&
      !(stage_valid_q && stage_q.park) && !park_ready_any && any_ready_q && any_head_valid_q;

  always_comb begin
    start_head       = any_head_q;
    start_head_valid = start_any;
    if (start_park) begin
      start_head       = park_head_q[park_ready_index];
      start_head_valid = 1'b1;
    end
  end

  assign replay_accept = walk_state_q == WALK_HOLD && replay_ready;
  assign read_en = start_head_valid || walk_state_q == WALK_HEAD ||
      (replay_accept && hold_q.next_valid);

  always_comb begin
    unique case (walk_state_q)
      WALK_HEAD: read_node = head_rd_data;
      WALK_HOLD: read_node = hold_q.next;
      default:   read_node = start_head;
    endcase
  end

  // LIST HEADS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_head_valid_q <= '0;
      park_valid_q      <= '0;
      park_ready_q      <= '0;
      any_head_valid_q  <= 1'b0;
      any_ready_q       <= 1'b0;
    end else begin
      // retry events
      if (unpark_valid) begin
        for (int park = 0; park < PARKS; park++) begin
          if (park_valid_q[park] && park_set_q[park] == unpark_set) begin
            park_ready_q[park] <= 1'b1;
          end
        end
      end
      if (unpark_valid || kick_any_set) begin
        any_ready_q <= 1'b1;
      end

      // lists taken by the walker
      if (start_miss) begin
        miss_head_valid_q[miss_replay_id] <= 1'b0;
      end
      if (start_park) begin
        park_valid_q[park_ready_index] <= 1'b0;
      end
      if (start_any) begin
        any_head_valid_q <= 1'b0;
        any_ready_q      <= 1'b0;
      end

      // insertion
      if (insert_valid) begin
        if (!insert_park) begin
          miss_head_valid_q[insert_miss] <= 1'b1;
        end else if (insert_to_any) begin
          any_head_valid_q <= 1'b1;
        end else if (insert_to_new) begin
          park_valid_q[park_free_index] <= 1'b1;
          park_ready_q[park_free_index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert_valid && insert_park) begin
      if (insert_to_any) begin
        any_head_q <= free_node;
      end else if (insert_to_new) begin
        park_set_q[park_free_index]  <= insert_set;
        park_head_q[park_free_index] <= free_node;
      end else begin
        park_head_q[park_match_index] <= free_node;
      end
    end
  end

  // WALKER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q     <= WALK_IDLE;
      walk_miss_q      <= 1'b0;
      miss_replay_done <= 1'b0;
    end else begin
      miss_replay_done <= 1'b0;
      unique case (walk_state_q)
        WALK_IDLE: begin
          walk_miss_q <= start_miss;
          if (start_miss && miss_head_valid_q[miss_replay_id]) begin
            walk_state_q <= WALK_HEAD;
          end else if (start_head_valid) begin
            walk_state_q <= WALK_DATA;
          end else if (start_miss) begin
            miss_replay_done <= 1'b1;
          end
        end
        WALK_HEAD: begin
          walk_state_q <= WALK_DATA;
        end
        WALK_DATA: begin
          walk_state_q <= WALK_HOLD;
        end
        default: begin
          if (replay_accept) begin
            if (hold_q.next_valid) begin
              walk_state_q <= WALK_DATA;
            end else begin
              walk_state_q     <= WALK_IDLE;
              miss_replay_done <= walk_miss_q;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      walk_node_q <= read_node;
    end
    if (walk_state_q == WALK_DATA) begin
      hold_q <= read_data;
    end
  end

  assign replay_valid = walk_state_q == WALK_HOLD;
  assign replay_req   = hold_q.req;

endmodule
