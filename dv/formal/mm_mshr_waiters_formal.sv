// Formal harness of the waiter and retry lists around one tracked request.
module mm_mshr_waiters_formal
  import mm_pkg::*;
#(
    localparam int unsigned SET_W = 1,
    localparam int unsigned ID_W  = 1
) (
    input logic clk,

    // FREE INPUTS
    input logic             insert_valid_in,
    input logic             insert_park_in,
    input logic [ ID_W-1:0] insert_id_in,
    input logic [SET_W-1:0] insert_set_in,
    input logic             insert_any_set_in,
    input logic             insert_mark_in,        // the tracked request
    input logic [      3:0] insert_tag_in,
    input logic             unpark_valid_in,
    input logic [SET_W-1:0] unpark_set_in,
    input logic             kick_any_set_in,
    input logic             replay_request_in,
    input logic [ ID_W-1:0] replay_request_id_in,
    input logic             replay_ready_in
);

  localparam int unsigned IDS = 2 ** ID_W;
  localparam int unsigned GAP = 2;  // cycles from the last insert of a miss to its replay

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // DUT
  logic                 init_done;
  logic                 insert_fire;
  xlt_req_t             insert_req;
  logic                 miss_replay_valid_q;
  miss_id_t             miss_replay_id_q;
  logic                 miss_replay_ready;
  logic                 miss_replay_done;
  logic                 replay_valid;
  xlt_req_t             replay_req;
  logic                 unpark_fire;
  logic                 kick_fire;

  // INPUTS AFTER THE SWEEP
  // Every input is held at zero until the node sweep is done, as mm_xlt waits for init_done. The
  // proof starts from a simulated state, which must not pick up unknown values on the way.
  logic                 live;
  logic                 insert_valid;
  logic                 insert_park;
  logic     [ ID_W-1:0] insert_id;
  logic     [SET_W-1:0] insert_set;
  logic                 insert_any_set;
  logic                 insert_mark;
  logic     [      3:0] insert_tag;
  logic                 unpark_valid;
  logic     [SET_W-1:0] unpark_set;
  logic                 kick_any_set;
  logic                 replay_request;
  logic     [ ID_W-1:0] replay_request_id;
  logic                 replay_ready;

  assign live              = rst_n && init_done;
  assign insert_valid      = live & insert_valid_in;
  assign insert_park       = live & insert_park_in;
  assign insert_id         = live ? insert_id_in : '0;
  assign insert_set        = live ? insert_set_in : '0;
  assign insert_any_set    = live & insert_any_set_in;
  assign insert_mark       = live & insert_mark_in;
  assign insert_tag        = live ? insert_tag_in : '0;
  assign unpark_valid      = live & unpark_valid_in;
  assign unpark_set        = live ? unpark_set_in : '0;
  assign kick_any_set      = live & kick_any_set_in;
  assign replay_request    = live & replay_request_in;
  assign replay_request_id = live ? replay_request_id_in : '0;
  assign replay_ready      = live & replay_ready_in;
  assign insert_fire       = insert_valid;
  assign unpark_fire       = unpark_valid;
  assign kick_fire         = kick_any_set;

  always_comb begin
    insert_req     = '0;
    insert_req.op  = XOP_WRITE;
    insert_req.ctx = ctx_t'({insert_mark, insert_tag});
  end

  mm_mshr_waiters #(
      .SET_W(SET_W)
  ) u_waiters (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .insert_valid     (insert_fire),
      .insert_park      (insert_park),
      .insert_miss      (miss_id_t'(insert_id)),
      .insert_set       (insert_set),
      .insert_any_set   (insert_any_set),
      .insert_req       (insert_req),
      .unpark_valid     (unpark_fire),
      .unpark_set       (unpark_set),
      .kick_any_set     (kick_fire),
      .miss_replay_valid(miss_replay_valid_q),
      .miss_replay_ready(miss_replay_ready),
      .miss_replay_id   (miss_replay_id_q),
      .miss_replay_done (miss_replay_done),
      .replay_valid     (replay_valid),
      .replay_ready     (replay_ready),
      .replay_req       (replay_req)
  );

  // MISS ENTRIES
  // A miss is replayed once at a time, GAP cycles or more after its last insertion, and takes no
  // new waiter from its replay request until its replay is done.
  logic [IDS-1:0] closed_q;
  logic [    1:0] quiet_q                                              [IDS];
  logic           walking_q;  // miss replay started, done not yet seen
  logic           request_fire;

  assign request_fire = replay_request && !miss_replay_valid_q &&
      !walking_q && !closed_q[replay_request_id] && quiet_q[replay_request_id] >= 2'(GAP) &&
      !(insert_fire && !insert_park && insert_id == replay_request_id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_q            <= '0;
      walking_q           <= 1'b0;
      miss_replay_valid_q <= 1'b0;
      miss_replay_id_q    <= '0;
      for (int id = 0; id < IDS; id++) begin
        quiet_q[id] <= 2'(GAP);
      end
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (insert_fire && !insert_park && insert_id == ID_W'(id)) begin
          quiet_q[id] <= '0;
        end else if (quiet_q[id] != 2'(GAP)) begin
          quiet_q[id] <= quiet_q[id] + 2'd1;
        end
      end
      if (request_fire) begin
        miss_replay_valid_q         <= 1'b1;
        miss_replay_id_q            <= miss_id_t'(replay_request_id);
        closed_q[replay_request_id] <= 1'b1;
      end
      if (miss_replay_valid_q && miss_replay_ready) begin
        miss_replay_valid_q <= 1'b0;
        walking_q           <= 1'b1;
      end
      if (miss_replay_done) begin
        walking_q                         <= 1'b0;
        closed_q[ID_W'(miss_replay_id_q)] <= 1'b0;
      end
    end
  end

  // TRACKED REQUEST
  logic            mark_inserted_q;
  logic            mark_park_q;
  logic [ID_W-1:0] mark_id_q;
  logic [     3:0] mark_tag_q;
  logic            mark_replayed_q;
  logic            mark_walk_q;  // a replay of its miss started after the insertion
  logic            mark_out;

  assign mark_out = replay_valid && replay_ready && replay_req.ctx[4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_inserted_q <= 1'b0;
      mark_replayed_q <= 1'b0;
      mark_walk_q     <= 1'b0;
    end else begin
      if (insert_fire && insert_mark) begin
        mark_inserted_q <= 1'b1;
        mark_park_q     <= insert_park;
        mark_id_q       <= insert_id;
        mark_tag_q      <= insert_tag;
      end
      if (mark_out) begin
        mark_replayed_q <= 1'b1;
      end
      if (mark_inserted_q && !mark_park_q && miss_replay_valid_q && miss_replay_ready &&
          ID_W'(miss_replay_id_q) == mark_id_q) begin
        mark_walk_q <= 1'b1;
      end
    end
  end

  // INPUT CONSTRAINTS
  // The tracked request is inserted once, and a miss takes waiters only while it is open.
  always_comb begin
    if (rst_n) begin
      assume (!(insert_fire && insert_mark && mark_inserted_q));
      assume (!(insert_fire && !insert_park && closed_q[insert_id]));
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_n) begin
      // The tracked request leaves once, after it entered, and unchanged
      if (mark_out) begin
        assert (mark_inserted_q && !mark_replayed_q);
        assert (replay_req.ctx[3:0] == mark_tag_q);
      end

      // A miss replay that started after the insertion has replayed the request when it is done
      if (miss_replay_done && mark_walk_q && ID_W'(miss_replay_id_q) == mark_id_q) begin
        assert (mark_replayed_q || mark_out);
      end
    end
  end

endmodule
