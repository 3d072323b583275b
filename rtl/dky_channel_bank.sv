// Staged and triplicated per-channel settings of one lane, with its configuration bus port.
module dky_channel_bank
  import dky_pkg::*;
#(
  parameter int NUM_CHANNELS  = 128,
  parameter int NUM_NEIGHBORS = 8,
  parameter int LANE_INDEX    = 0
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                test_mode,
  input  logic [PHASE_W-1:0]                  pl_bank_phase,
  input  logic                                pl_bank_realign,
  input  logic                                lane_bank_map_skip,  // next slot's crossing skipped
  input  logic [COMMIT_STAGES-1:0]            cfg_bank_commit_stage,
  input  cfg_bus_req_t                        cfg_bank_req,
  output cfg_bus_rsp_t                        bank_cfg_rsp,
  output logic                                bank_cfg_tmr_corrected,
  output chan_cfg_t [SLOTS_PER_LANE-1:0]      bank_lane_cfg,
  output logic [SLOTS_PER_LANE-1:0]           bank_lane_mask,
  output chan_map_t                           bank_nk_map,
  output logic [SLOT_W-1:0]                   bank_rb_slot,
  output logic                                bank_hf_clear,
  input  logic [ACC_W-1:0]                    pt_bank_acc,
  input  logic [NOISE_W-1:0]                  pt_bank_noise,
  input  logic                                pt_bank_acquiring,
  input  logic [HIT_COUNT_W-1:0]              hf_bank_hit_count
);

  localparam int NUM_LANES = num_lanes(NUM_CHANNELS);
  localparam int NUM_SLOTS = num_slots(NUM_CHANNELS);
  localparam int MAP_BITS = NUM_NEIGHBORS * MAP_W;
  localparam int CFG_BITS = $bits(chan_cfg_t);
  localparam int BYTES = APB_DATA_W / 8;
  localparam int GROUPS = 2 * SLOTS_PER_LANE;  // settings and map of every slot
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int MAP_LOAD_PHASE = PHASE_LAST - 1;

  localparam chan_cfg_t CFG_RESET = '{
      mask: 1'b0,
      thr_noise_mode: 1'b0,
      thr_counts: THR_COUNTS_W'(20),
      thr_mult: THR_MULT_W'(8'h50),
      coef_a: '0,
      coef_b: '0,
      coef_g: COEF_W'(16'h0400),
      tp_enable: 1'b1
  };
  localparam chan_cfg_t CFG_UNUSED = '{
      mask: 1'b1,
      thr_noise_mode: 1'b0,
      thr_counts: THR_COUNTS_W'(20),
      thr_mult: THR_MULT_W'(8'h50),
      coef_a: '0,
      coef_b: '0,
      coef_g: COEF_W'(16'h0400),
      tp_enable: 1'b0
  };
  localparam logic [MAP_BITS-1:0] MAP_RESET = {NUM_NEIGHBORS{MAP_NONE}};

  // FIELDS WITH DIRTY BITS
  typedef enum logic [2:0] {
    DIRTY_CTRL       = 3'd0,
    DIRTY_THRESHOLD  = 3'd1,
    DIRTY_COEF_A     = 3'd2,
    DIRTY_COEF_B     = 3'd3,
    DIRTY_COEF_G     = 3'd4,
    DIRTY_NEIGHBOR_0 = 3'd5,
    DIRTY_NEIGHBOR_1 = 3'd6
  } dirty_field_e;
  localparam int DIRTY_FIELDS = 7;

  function automatic logic slot_used(input int slot);
    int gslot;
    gslot = slot * NUM_LANES + LANE_INDEX;
    return gslot < NUM_CHANNELS || gslot >= NUM_SLOTS - NUM_SHADOW;
  endfunction

  function automatic logic slot_physics(input int slot);
    return slot * NUM_LANES + LANE_INDEX < NUM_CHANNELS;
  endfunction

  // REQUEST STAGE
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [SLOT_W-1:0]     slot;
    cfg_field_e            field;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0]            wstrb;
  } bank_req_t;

  bank_req_t req_s1;
  logic      req_hit;

  assign req_hit = cfg_bank_req.valid && (cfg_bank_req.lane == LANE_INDEX[LANE_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_s1 <= '0;
    end else begin
      req_s1.valid <= req_hit;
      if (req_hit) begin
        req_s1.write <= cfg_bank_req.write;
        req_s1.slot <= cfg_bank_req.slot;
        req_s1.field <= cfg_bank_req.field;
        req_s1.wdata <= cfg_bank_req.wdata;
        req_s1.wstrb <= cfg_bank_req.wstrb;
      end
    end
  end

  assign bank_rb_slot = req_s1.slot;
  assign bank_hf_clear = req_s1.valid && req_s1.write && (req_s1.field == FIELD_HIT_COUNT);

  // STAGED, DIRTY AND ACTIVE COPIES
  chan_cfg_t [SLOTS_PER_LANE-1:0]                  staged_cfg;
  logic [SLOTS_PER_LANE-1:0][MAP_BITS-1:0]         staged_map;
  chan_cfg_t [SLOTS_PER_LANE-1:0]                  active_cfg;
  logic [SLOTS_PER_LANE-1:0][MAP_BITS-1:0]         active_map;
  logic [SLOTS_PER_LANE-1:0]                       cfg_mismatch;
  logic [SLOTS_PER_LANE-1:0]                       map_mismatch;
  logic [SLOTS_PER_LANE-1:0]                       cfg_load;
  logic [SLOTS_PER_LANE-1:0]                       map_load;
  logic [GROUPS-1:0]                               scrub_select;
  logic [SLOTS_PER_LANE-1:0]                       slot_staged_write;
  logic [SLOTS_PER_LANE-1:0][2:0]                  cfg_copy_write;
  logic [SLOTS_PER_LANE-1:0][2:0]                  map_copy_write;

  // Read image of the addressed staged field
  logic [APB_DATA_W-1:0] staged_image;
  logic [APB_DATA_W-1:0] write_mask;
  logic [APB_DATA_W-1:0] write_image;
  chan_cfg_t             addressed_cfg;
  logic [MAP_BITS-1:0]   addressed_map;
  logic [2*APB_DATA_W-1:0] addressed_map_words;

  always_comb begin
    addressed_cfg = CFG_RESET;
    addressed_map = MAP_RESET;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      if (req_s1.slot == SLOT_W'(slot)) begin
        addressed_cfg = staged_cfg[slot];
        addressed_map = staged_map[slot];
      end
    end
  end

  always_comb begin
    addressed_map_words = '1;
    addressed_map_words[MAP_BITS-1:0] = addressed_map;
  end

  always_comb begin
    staged_image = '0;
    unique case (req_s1.field)
      FIELD_CTRL: begin
        staged_image[2:0] = {
          addressed_cfg.tp_enable,
          addressed_cfg.thr_noise_mode,
          addressed_cfg.mask
        };
      end
      FIELD_THRESHOLD: begin
        staged_image[THR_COUNTS_W-1:0] = addressed_cfg.thr_counts;
        staged_image[16+:THR_MULT_W] = addressed_cfg.thr_mult;
      end
      FIELD_COEF_A: staged_image[COEF_W-1:0] = addressed_cfg.coef_a;
      FIELD_COEF_B: staged_image[COEF_W-1:0] = addressed_cfg.coef_b;
      FIELD_COEF_G: staged_image[COEF_W-1:0] = addressed_cfg.coef_g;
      FIELD_NEIGHBOR_0: staged_image = addressed_map_words[0+:APB_DATA_W];
      FIELD_NEIGHBOR_1: staged_image = addressed_map_words[APB_DATA_W+:APB_DATA_W];
      default: staged_image = '0;
    endcase
  end

  always_comb begin
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      write_mask[byte_index*8+:8] = {8{req_s1.wstrb[byte_index]}};
    end
  end

  assign write_image = (staged_image & ~write_mask) | (req_s1.wdata & write_mask);

  // COMMIT TIMING
  // The neighbour map is copied two cycles before its stage pulse, so that the
  // registered map output shows the new entries from slot 0 of the stage period.
  // Staged values cannot change then, because staged writes wait for the commit.
  logic                map_armed;
  logic                map_commit;
  logic                map_copy_due;
  logic                cfg_commit;
  logic [MAP_BITS-1:0] map_first_copy;  // slot 0 entries as the copy leaves them
  logic [MAP_BITS-1:0] map_second_copy;  // slot 1 entries as the copy leaves them

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_armed <= 1'b0;
    end else if (cfg_bank_commit_stage[3] || cfg_bank_commit_stage[4] || map_commit) begin
      map_armed <= cfg_bank_commit_stage[3] && !cfg_bank_commit_stage[4];
    end
  end

  // Stages 1, 2 and 5 to 7 carry no per-channel values
  // verilator lint_off UNUSEDSIGNAL
  logic unused_stages;
  assign unused_stages = ^{cfg_bank_commit_stage[2:1], cfg_bank_commit_stage[COMMIT_STAGES-1:5]};
  // verilator lint_on UNUSEDSIGNAL

  assign map_commit = (map_armed && pl_bank_phase == PHASE_W'(MAP_LOAD_PHASE)) || cfg_bank_commit_stage[4];
  assign map_copy_due = map_armed || cfg_bank_commit_stage[3] || cfg_bank_commit_stage[4];
  assign cfg_commit = cfg_bank_commit_stage[0];

  // SCRUBBER
  logic [GROUP_W-1:0] scrub_group;
  logic               scrub_rewrite;
  logic               scrub_rewrite_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_group <= '0;
    end else begin
      scrub_group <= (scrub_group == GROUP_W'(GROUPS - 1)) ? '0 : scrub_group + 1'b1;
    end
  end

  always_comb begin
    scrub_select = '0;
    scrub_select[scrub_group] = 1'b1;
  end

  always_comb begin
    scrub_rewrite = 1'b0;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      scrub_rewrite |= scrub_select[slot] && cfg_mismatch[slot] && !cfg_load[slot];
      scrub_rewrite |= scrub_select[SLOTS_PER_LANE+slot] && map_mismatch[slot] && !map_load[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_rewrite_s1 <= 1'b0;
    end else begin
      scrub_rewrite_s1 <= scrub_rewrite;
    end
  end

  assign bank_cfg_tmr_corrected = scrub_rewrite_s1;

  // CLOCK GATES
  // The staged copy opens for a write, each active copy for a load or for a
  // scrub that rewrites it, and the dirty bits for a write or a commit stage.
  logic       staged_enable;
  logic       dirty_enable;
  logic       staged_clk;
  logic       dirty_clk;
  logic [2:0] copy_clk;

  assign staged_enable = |slot_staged_write;
  assign dirty_enable = staged_enable || cfg_commit || map_commit;

  dky_clock_gate u_staged_gate (
    .clk       (clk),
    .cg_enable (staged_enable),
    .test_mode (test_mode),
    .gated_clk (staged_clk)
  );

  dky_clock_gate u_dirty_gate (
    .clk       (clk),
    .cg_enable (dirty_enable),
    .test_mode (test_mode),
    .gated_clk (dirty_clk)
  );

  dky_tmr_copy_gates #(
    .NUM_REGS (GROUPS)
  ) u_copy_gates (
    .clk            (clk),
    .test_mode      (test_mode),
    .tmr_copy_write ({map_copy_write, cfg_copy_write}),
    .tmr_copy_clk   (copy_clk)
  );

  // PER SLOT
  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_slot
    if (slot_used(slot)) begin : g_used
      logic [DIRTY_FIELDS-1:0] field_write;
      logic [DIRTY_FIELDS-1:0] slot_dirty;
      logic [DIRTY_FIELDS-1:0] dirty_next;
      chan_cfg_t               cfg_load_value;
      logic [MAP_BITS-1:0]     map_load_value;
      logic                    slot_write;

      assign slot_write = req_s1.valid && req_s1.write && (req_s1.slot == SLOT_W'(slot));

      always_comb begin
        field_write = '0;
        field_write[DIRTY_CTRL] = slot_write && (req_s1.field == FIELD_CTRL);
        field_write[DIRTY_THRESHOLD] = slot_write && (req_s1.field == FIELD_THRESHOLD);
        field_write[DIRTY_COEF_A] = slot_write && (req_s1.field == FIELD_COEF_A);
        field_write[DIRTY_COEF_B] = slot_write && (req_s1.field == FIELD_COEF_B);
        field_write[DIRTY_COEF_G] = slot_write && (req_s1.field == FIELD_COEF_G);
        field_write[DIRTY_NEIGHBOR_0] = slot_write && (req_s1.field == FIELD_NEIGHBOR_0);
        field_write[DIRTY_NEIGHBOR_1] = slot_write && (req_s1.field == FIELD_NEIGHBOR_1)
          && (NUM_NEIGHBORS > 4);
      end

      assign slot_staged_write[slot] = |field_write;

      // Staged copy
      always_ff @(posedge staged_clk or negedge rst_n) begin
        if (!rst_n) begin
          staged_cfg[slot] <= CFG_RESET;
        end else if (|field_write[DIRTY_COEF_G:DIRTY_CTRL]) begin
          if (field_write[DIRTY_CTRL]) begin
            staged_cfg[slot].mask <= write_image[0];
            staged_cfg[slot].thr_noise_mode <= write_image[1];
            staged_cfg[slot].tp_enable <= write_image[2];
          end
          if (field_write[DIRTY_THRESHOLD]) begin
            staged_cfg[slot].thr_counts <= write_image[THR_COUNTS_W-1:0];
            staged_cfg[slot].thr_mult <= write_image[16+:THR_MULT_W];
          end
          if (field_write[DIRTY_COEF_A]) begin
            staged_cfg[slot].coef_a <= write_image[COEF_W-1:0];
          end
          if (field_write[DIRTY_COEF_B]) begin
            staged_cfg[slot].coef_b <= write_image[COEF_W-1:0];
          end
          if (field_write[DIRTY_COEF_G]) begin
            staged_cfg[slot].coef_g <= write_image[COEF_W-1:0];
          end
        end
      end

      logic [2*APB_DATA_W-1:0] staged_map_words;
      logic [2*APB_DATA_W-1:0] staged_map_next;

      always_comb begin
        staged_map_words = '1;
        staged_map_words[MAP_BITS-1:0] = staged_map[slot];
        staged_map_next = staged_map_words;
        if (field_write[DIRTY_NEIGHBOR_0]) begin
          staged_map_next[0+:APB_DATA_W] = write_image;
        end
        if (field_write[DIRTY_NEIGHBOR_1]) begin
          staged_map_next[APB_DATA_W+:APB_DATA_W] = write_image;
        end
      end

      // verilator lint_off UNUSEDSIGNAL
      logic unused_map_words;
      assign unused_map_words = ^staged_map_next;
      // verilator lint_on UNUSEDSIGNAL

      always_ff @(posedge staged_clk or negedge rst_n) begin
        if (!rst_n) begin
          staged_map[slot] <= MAP_RESET;
        end else if (field_write[DIRTY_NEIGHBOR_0] || field_write[DIRTY_NEIGHBOR_1]) begin
          staged_map[slot] <= staged_map_next[MAP_BITS-1:0];
        end
      end

      // Dirty bits
      always_comb begin
        dirty_next = slot_dirty;
        if (cfg_commit) begin
          dirty_next[DIRTY_COEF_G:DIRTY_CTRL] = '0;
        end
        if (map_commit) begin
          dirty_next[DIRTY_NEIGHBOR_1:DIRTY_NEIGHBOR_0] = '0;
        end
        dirty_next |= field_write;
      end

      always_ff @(posedge dirty_clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_dirty <= '0;
        end else if (|field_write || cfg_commit || map_commit) begin
          slot_dirty <= dirty_next;
        end
      end

      // Active copies
      always_comb begin
        cfg_load_value = active_cfg[slot];
        if (slot_dirty[DIRTY_CTRL]) begin
          cfg_load_value.mask = staged_cfg[slot].mask;
          cfg_load_value.thr_noise_mode = staged_cfg[slot].thr_noise_mode;
          cfg_load_value.tp_enable = staged_cfg[slot].tp_enable;
        end
        if (slot_dirty[DIRTY_THRESHOLD]) begin
          cfg_load_value.thr_counts = staged_cfg[slot].thr_counts;
          cfg_load_value.thr_mult = staged_cfg[slot].thr_mult;
        end
        if (slot_dirty[DIRTY_COEF_A]) begin
          cfg_load_value.coef_a = staged_cfg[slot].coef_a;
        end
        if (slot_dirty[DIRTY_COEF_B]) begin
          cfg_load_value.coef_b = staged_cfg[slot].coef_b;
        end
        if (slot_dirty[DIRTY_COEF_G]) begin
          cfg_load_value.coef_g = staged_cfg[slot].coef_g;
        end
      end

      always_comb begin
        for (int entry = 0; entry < NUM_NEIGHBORS; entry++) begin
          map_load_value[entry*MAP_W+:MAP_W] = slot_dirty[int'(DIRTY_NEIGHBOR_0) + entry / 4]
            ? staged_map[slot][entry*MAP_W+:MAP_W] : active_map[slot][entry*MAP_W+:MAP_W];
        end
      end

      if (slot == 0) begin : g_first
        assign map_first_copy = map_load_value;
      end

      if (slot == 1) begin : g_second
        assign map_second_copy = map_load_value;
      end

      assign cfg_load[slot] = cfg_commit && |slot_dirty[DIRTY_COEF_G:DIRTY_CTRL];
      assign map_load[slot] = map_commit && |slot_dirty[DIRTY_NEIGHBOR_1:DIRTY_NEIGHBOR_0];

      dky_tmr_reg #(
        .WIDTH       (CFG_BITS),
        .RESET_VALUE (CFG_RESET)
      ) u_cfg_tmr (
        .clk            (clk),
        .tmr_copy_clk   (copy_clk),
        .rst_n          (rst_n),
        .tmr_load       (cfg_load[slot]),
        .tmr_load_value (cfg_load_value),
        .tmr_scrub      (scrub_select[slot]),
        .tmr_voted      (active_cfg[slot]),
        .tmr_mismatch   (cfg_mismatch[slot]),
        .tmr_copy_write (cfg_copy_write[slot])
      );

      dky_tmr_reg #(
        .WIDTH       (MAP_BITS),
        .RESET_VALUE (MAP_RESET)
      ) u_map_tmr (
        .clk            (clk),
        .tmr_copy_clk   (copy_clk),
        .rst_n          (rst_n),
        .tmr_load       (map_load[slot]),
        .tmr_load_value (map_load_value),
        .tmr_scrub      (scrub_select[SLOTS_PER_LANE + slot]),
        .tmr_voted      (active_map[slot]),
        .tmr_mismatch   (map_mismatch[slot]),
        .tmr_copy_write (map_copy_write[slot])
      );
    end else begin : g_unused
      assign staged_cfg[slot] = CFG_UNUSED;
      assign staged_map[slot] = MAP_RESET;
      assign active_cfg[slot] = CFG_UNUSED;
      assign active_map[slot] = MAP_RESET;
      assign cfg_mismatch[slot] = 1'b0;
      assign map_mismatch[slot] = 1'b0;
      assign cfg_load[slot] = 1'b0;
      assign map_load[slot] = 1'b0;
      assign slot_staged_write[slot] = 1'b0;
      assign cfg_copy_write[slot] = '0;
      assign map_copy_write[slot] = '0;
    end

    assign bank_lane_cfg[slot] = active_cfg[slot];
    assign bank_lane_mask[slot] = active_cfg[slot].mask;
  end

  // NEIGHBOUR MAP OUTPUT
  // Entries of slot s are registered in the cycle before phase s. A realigning
  // strobe restarts the phases, so slot 0 follows it. A strobe that cuts the
  // stage-3 period before the early copy leaves the copy to stage 4, so the
  // registers of slots 0 and 1 take the copied entries ahead of it. The strobe
  // arrives late, so it only picks between values formed from registers.
  // The physics slots of a skipped crossing need no entries, so for them the
  // select stays at zero and the registers keep their clock stopped.
  logic [SLOT_W-1:0]         map_next_slot;
  logic [SLOTS_PER_LANE-1:0] map_select;
  logic [MAP_BITS-1:0]       map_next;
  logic                      map_enable;
  logic                      map_clk;

  assign map_next_slot = (pl_bank_phase >= PHASE_W'(PHASE_LAST)) ? '0 : SLOT_W'(pl_bank_phase + 1'b1);

  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_map_select
    if (slot_physics(slot)) begin : g_physics
      assign map_select[slot] = map_next_slot == SLOT_W'(slot) && !lane_bank_map_skip;
    end else begin : g_other
      assign map_select[slot] = map_next_slot == SLOT_W'(slot);
    end
  end

  always_comb begin
    map_next = '0;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      map_next |= active_map[slot] & {MAP_BITS{map_select[slot]}};
    end
    if (cfg_bank_commit_stage[4]) begin
      map_next = map_second_copy;
    end
    if (pl_bank_realign) begin
      map_next = map_copy_due ? map_first_copy : active_map[0];
    end
  end

  assign map_enable = |map_select || cfg_bank_commit_stage[4] || pl_bank_realign;

  dky_clock_gate u_map_gate (
    .clk       (clk),
    .cg_enable (map_enable),
    .test_mode (test_mode),
    .gated_clk (map_clk)
  );

  always_ff @(posedge map_clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_nk_map <= {MAX_NEIGHBORS{MAP_NONE}};
    end else if (map_enable) begin
      for (int entry = 0; entry < MAX_NEIGHBORS; entry++) begin
        bank_nk_map[entry] <= (entry < NUM_NEIGHBORS) ? map_next[(entry % NUM_NEIGHBORS)*MAP_W+:MAP_W] : MAP_NONE;
      end
    end
  end

  // READBACK AND RESPONSE
  logic [APB_DATA_W-1:0] read_image;
  logic                  addressed_mask;

  always_comb begin
    addressed_mask = 1'b1;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      if (req_s1.slot == SLOT_W'(slot)) begin
        addressed_mask = active_cfg[slot].mask;
      end
    end
  end

  always_comb begin
    read_image = '0;
    unique case (req_s1.field)
      FIELD_PEDESTAL: read_image[ACC_W-1:0] = pt_bank_acc;
      FIELD_NOISE: read_image[NOISE_W-1:0] = pt_bank_noise;
      FIELD_HIT_COUNT: read_image[HIT_COUNT_W-1:0] = hf_bank_hit_count;
      FIELD_STATUS: read_image[1:0] = {addressed_mask, pt_bank_acquiring};
      default: read_image = staged_image;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_cfg_rsp <= '0;
    end else begin
      bank_cfg_rsp.valid <= req_s1.valid;
      if (req_s1.valid) begin
        bank_cfg_rsp.rdata <= req_s1.write ? '0 : read_image;
      end
    end
  end

endmodule
