// Slide walk of the order table, one build at a time.
module qlb_ot_walk
  import qlb_pkg::*;
  import qlb_ot_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  slide_req_t                  i_slide_req,
    input  epoch_t     [ NUM_BOOKS-1:0] i_epoch,
    input  book_vec_t                   i_epoch_adv,    // books whose epoch advances this cycle
    // ISSUE STAGE
    input  logic                        i_walk,         // the RAM port is free for a walk step
    output logic                        o_scan,         // the step reads o_scan_idx
    output set_idx_t                    o_scan_idx,
    // RESOLVE STAGE, two cycles after the issue
    input  ot_row_t    [NUM_HALVES-1:0] i_row,          // newest rows of the step
    input  ot_cam_t                     i_cam,
    // WALK POSITION
    output logic                        o_building,
    output book_t                       o_book,
    output set_idx_t                    o_set_start,
    output set_cnt_t                    o_set_done,     // set steps resolved
    output cam_vec_t                    o_cam_walked,
    // LADDER
    output rb_add_t                     o_rb_add,
    output walk_done_t                  o_walk_done,
    output logic                        o_walk_active,
    output book_t                       o_walk_book
);

  localparam int LOAD_W = ADD_QUEUE_W + 2;

  typedef logic [LOAD_W-1:0] load_t;
  typedef logic [PRICE_W:0] wide_price_t;

  // ---------------------------------------------------------------------------
  // BUILD CONTROL
  // ---------------------------------------------------------------------------
  ot_walk_phase_e                 phase_r;
  book_t                          book_r;
  epoch_t                         build_epoch_r;
  price_t                         base_r;
  wide_price_t                    beyond_hi_r;  // base + NUM_TICKS, a cycle after the start
  price_t                         enter_lo_r;
  price_t                         enter_hi_r;
  logic           [          1:0] build_r;
  set_idx_t                       scan_ptr_r;  // runs on across builds
  set_idx_t                       start_r;
  set_cnt_t                       issued_r;
  set_cnt_t                       set_done_r;
  cam_step_t                      cam_issue_r;
  cam_vec_t                       cam_walked_r;
  logic                           allow_r;

  logic                           active;
  logic                           kill;
  logic                           take;
  logic                           issue_set;
  logic                           issue_cam;
  logic                           finish;
  logic                           next_valid;
  // verilator lint_off UNUSEDSIGNAL
  slide_req_t                     next_req;  // its valid bit is next_valid
  // verilator lint_on UNUSEDSIGNAL
  logic           [ADD_QUEUE_W:0] queue_count;
  logic                           queue_busy;

  // Scan pipeline
  logic                           c_set_r;
  logic                           c_cam_r;
  cam_step_t                      c_group_r;
  logic                           x_set_r;
  logic                           x_cam_r;
  cam_step_t                      x_group_r;
  logic                           s_valid_r;
  ot_scan_entry_t [STEP_ADDS-1:0] s_entry_r;
  logic                           k_valid_r;
  step_vec_t                      k_push_r;
  ot_rb_entry_t   [STEP_ADDS-1:0] k_entry_r;

  qlb_ot_slides u_slides (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_slide_req),
      .i_epoch    (i_epoch),
      .i_epoch_adv(i_epoch_adv),
      .i_take     (take),
      .o_valid    (next_valid),
      .o_req      (next_req)
  );

  assign active = (phase_r != WALK_IDLE);
  assign kill = active && i_epoch_adv[book_r];
  assign take = !active && next_valid;
  assign issue_set = i_walk && (phase_r == WALK_SETS) && allow_r;
  assign issue_cam = i_walk && (phase_r == WALK_CAM) && allow_r;
  assign finish    = (phase_r == WALK_DRAIN) && !c_set_r && !c_cam_r && !x_set_r && !x_cam_r
                     && !s_valid_r && !k_valid_r && (queue_count == '0) && !queue_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= WALK_IDLE;
    end else if (kill) begin
      phase_r <= WALK_IDLE;
    end else begin
      case (phase_r)
        WALK_IDLE: begin
          if (take) begin
            phase_r <= WALK_SETS;
          end
        end
        WALK_SETS: begin
          if (issue_set && (issued_r == set_cnt_t'(HALF_SETS - 1))) begin
            phase_r <= WALK_CAM;
          end
        end
        WALK_CAM: begin
          if (issue_cam && (cam_issue_r == cam_step_t'(CAM_STEPS - 1))) begin
            phase_r <= WALK_DRAIN;
          end
        end
        default: begin
          if (finish) begin
            phase_r <= WALK_IDLE;
          end
        end
      endcase
    end
  end

  // Position of the build
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_ptr_r   <= '0;
      issued_r     <= '0;
      set_done_r   <= '0;
      cam_issue_r  <= '0;
      cam_walked_r <= '0;
      book_r       <= '0;
    end else begin
      if (issue_set) begin
        scan_ptr_r <= scan_ptr_r + 1'b1;
      end
      if (take) begin
        issued_r     <= '0;
        set_done_r   <= '0;
        cam_issue_r  <= '0;
        cam_walked_r <= '0;
        book_r       <= next_req.book;
      end else begin
        if (issue_set) begin
          issued_r <= issued_r + 1'b1;
        end
        if (issue_cam) begin
          cam_issue_r <= cam_issue_r + 1'b1;
        end
        if (x_set_r) begin
          set_done_r <= set_done_r + 1'b1;
        end
        if (x_cam_r) begin
          for (int j = 0; j < CAM_DEPTH; j++) begin
            if (cam_step_t'(j / CAM_STEP) == x_group_r) begin
              cam_walked_r[j] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      build_epoch_r <= next_req.epoch;
      base_r        <= next_req.base;
      enter_lo_r    <= next_req.enter_lo;
      enter_hi_r    <= next_req.enter_hi;
      build_r       <= next_req.build;
      start_r       <= scan_ptr_r;
    end
    beyond_hi_r <= {1'b0, base_r} + wide_price_t'(NUM_TICKS);
  end

  // Issue a step only while the queue can take a whole step from it and from
  // every step still in flight. The sum is taken a cycle early, which only
  // overstates the load.
  load_t steps;
  load_t load;

  always_comb begin
    steps = load_t'(c_set_r || c_cam_r) + load_t'(x_set_r || x_cam_r) + load_t'(s_valid_r)
            + load_t'(k_valid_r) + load_t'(issue_set || issue_cam);
    load = load_t'(queue_count) + (steps << $clog2(STEP_ADDS));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allow_r <= 1'b0;
    end else begin
      allow_r <= (32'(load) + STEP_ADDS) <= ADD_QUEUE_DEPTH;
    end
  end

  assign o_scan     = issue_set;
  assign o_scan_idx = scan_ptr_r;

  // ---------------------------------------------------------------------------
  // SCAN PIPELINE
  // ---------------------------------------------------------------------------
  // A step killed with its build still passes through the table as a retire
  // step, and only its scan is dropped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_set_r   <= 1'b0;
      c_cam_r   <= 1'b0;
      x_set_r   <= 1'b0;
      x_cam_r   <= 1'b0;
      s_valid_r <= 1'b0;
      k_valid_r <= 1'b0;
    end else begin
      c_set_r   <= issue_set && !kill;
      c_cam_r   <= issue_cam && !kill;
      x_set_r   <= c_set_r && !kill;
      x_cam_r   <= c_cam_r && !kill;
      s_valid_r <= x_set_r || x_cam_r;
      k_valid_r <= s_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c_group_r <= cam_issue_r;
    x_group_r <= c_group_r;
  end

  // Resolve: the newest rows or one group of CAM entries
  ot_scan_entry_t [STEP_ADDS-1:0] x_entry;

  always_comb begin
    x_entry = '0;
    if (x_cam_r) begin
      for (int j = 0; j < CAM_DEPTH; j++) begin
        if (cam_step_t'(j / CAM_STEP) == x_group_r) begin
          x_entry[j%CAM_STEP] = '{
              valid: i_cam[j].valid,
              book: i_cam[j].book,
              epoch: build_epoch_r,
              side: i_cam[j].side,
              price: i_cam[j].price,
              qty: i_cam[j].qty
          };
        end
      end
    end else begin
      for (int h = 0; h < NUM_HALVES; h++) begin
        for (int w = 0; w < NUM_WAYS; w++) begin
          x_entry[h*NUM_WAYS+w] = '{
              valid: i_row[h][w].valid,
              book: i_row[h][w].book,
              epoch: i_row[h][w].epoch,
              side: i_row[h][w].side,
              price: i_row[h][w].price,
              qty: i_row[h][w].qty
          };
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s_entry_r <= x_entry;
  end

  // Scan: live entries of the book, entering or beyond the new window
  step_vec_t                    k_push_nxt;
  ot_rb_entry_t [STEP_ADDS-1:0] k_entry_nxt;
  logic         [STEP_ADDS-1:0] own;
  logic         [STEP_ADDS-1:0] entering;
  logic         [STEP_ADDS-1:0] beyond;

  always_comb begin
    for (int i = 0; i < STEP_ADDS; i++) begin
      own[i] = s_entry_r[i].valid && (s_entry_r[i].book == book_r)
               && (s_entry_r[i].epoch == build_epoch_r);
      entering[i] = build_r[s_entry_r[i].side] && (s_entry_r[i].price >= enter_lo_r)
                    && (s_entry_r[i].price < enter_hi_r);
      if (s_entry_r[i].side == SIDE_BID) begin
        beyond[i] = ({1'b0, s_entry_r[i].price} >= beyond_hi_r);
      end else begin
        beyond[i] = (s_entry_r[i].price < base_r);
      end
      k_push_nxt[i] = s_valid_r && own[i] && (entering[i] || beyond[i]);
      k_entry_nxt[i] = '{
          book: book_r,
          epoch: build_epoch_r,
          side: s_entry_r[i].side,
          beyond: !entering[i],
          price: s_entry_r[i].price,
          qty: s_entry_r[i].qty
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      k_push_r <= '0;
    end else begin
      k_push_r <= k_push_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    k_entry_r <= k_entry_nxt;
  end

  qlb_ot_addq u_addq (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_push  (k_push_r),
      .i_entry (k_entry_r),
      .i_epoch (i_epoch),
      .o_count (queue_count),
      .o_busy  (queue_busy),
      .o_rb_add(o_rb_add)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_walk_done <= '0;
    end else begin
      o_walk_done.valid <= finish && !kill;
      o_walk_done.book  <= book_r;
    end
  end

  assign o_building    = active;
  assign o_book        = book_r;
  assign o_set_start   = start_r;
  assign o_set_done    = set_done_r;
  assign o_cam_walked  = cam_walked_r;
  assign o_walk_active = active;
  assign o_walk_book   = book_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_scan_in_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_scan |-> (phase_r == WALK_SETS))
  else $error("qlb_ot_walk: set step outside the set pass");
  a_set_done_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (32'(set_done_r) <= HALF_SETS) && (set_done_r <= issued_r))
  else $error("qlb_ot_walk: more set steps resolved than issued");
  a_pass_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   finish |-> (32'(set_done_r) == HALF_SETS) && (cam_walked_r == '1))
  else $error("qlb_ot_walk: walk done before every set and CAM entry was passed");
  a_no_slide_of_building_book :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_slide_req.valid && active |-> !((i_slide_req.book == book_r)
                   && (i_slide_req.epoch == i_epoch[book_r])))
  else $error("qlb_ot_walk: slide of the book being built");
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take |-> !c_set_r && !c_cam_r && !x_set_r && !x_cam_r)
  else $error("qlb_ot_walk: build started with a step of the last one in flight");
`endif

endmodule
