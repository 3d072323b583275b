// Global staged settings, their triplicated active copies and the scrubber.
module dky_cfg_global
  import dky_pkg::*;
#(
  parameter int LATENCY_DEPTH = 512
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          test_mode,
  input  logic                          cfg_glb_write,
  input  logic [GLOBAL_INDEX_W-1:0]     cfg_glb_index,
  input  logic [APB_DATA_W-1:0]         cfg_glb_wdata,
  input  logic [APB_DATA_W-1:0]         cfg_glb_byte_mask,
  input  logic                          cfg_glb_mode_write,
  input  run_mode_e                     cfg_glb_mode_value,
  input  logic [COMMIT_STAGES-1:0]      cfg_glb_commit_stage,
  input  logic                          cfg_glb_commit_done,
  output logic [APB_DATA_W-1:0]         glb_cfg_staged_value,
  output logic                          glb_cfg_tmr_corrected,
  output run_mode_e                     cfg_all_mode,
  output lane_global_cfg_t              cfg_all_global,
  output trig_cfg_t                     cfg_tt_trig,
  output tp_cfg_t                       cfg_tp_cfg
);

  localparam int WORD_W = APB_DATA_W;

  // STAGED REGISTER INDEX
  localparam int NUM_STAGED = GLOBAL_STAGED;
  localparam int STAGED_ORBIT_LEN = 0;
  localparam int STAGED_BCID_PRESET = 1;
  localparam int STAGED_LATENCY = 2;
  localparam int STAGED_WINDOW = 3;
  localparam int STAGED_TRIGGER = 4;
  localparam int STAGED_CAL = 5;
  localparam int STAGED_SAT_LEVEL = 6;
  localparam int STAGED_PILEUP = 7;
  localparam int STAGED_HIT_OPTIONS = 8;
  localparam int STAGED_PEDESTAL = 9;
  localparam int STAGED_NOISE_DEFAULT = 10;
  localparam int STAGED_SHADOW_BASELINE = 11;
  localparam int STAGED_EDGE_LEFT_0 = 12;
  localparam int STAGED_EDGE_LEFT_1 = 13;
  localparam int STAGED_EDGE_RIGHT_0 = 14;
  localparam int STAGED_EDGE_RIGHT_1 = 15;
  localparam int STAGED_TP_CTRL = 16;
  localparam int STAGED_TP_THRESHOLD = 17;
  localparam int STAGED_OF_CTRL = 18;

  typedef logic [NUM_STAGED-1:0][WORD_W-1:0] staged_words_t;

  function automatic staged_words_t staged_field_mask();
    staged_words_t mask = '0;
    mask[STAGED_ORBIT_LEN] = 32'h0000_0FFF;
    mask[STAGED_BCID_PRESET] = 32'h0000_0FFF;
    mask[STAGED_LATENCY] = 32'h0000_03FF;
    mask[STAGED_WINDOW] = 32'h0000_0177;
    mask[STAGED_TRIGGER] = 32'h0000_00FF;
    mask[STAGED_CAL] = 32'h0000_0FFF;
    mask[STAGED_SAT_LEVEL] = 32'h0000_3FFF;
    mask[STAGED_PILEUP] = 32'h000F_3FFF;
    mask[STAGED_HIT_OPTIONS] = 32'h0000_0031;
    mask[STAGED_PEDESTAL] = 32'h0000_007F;
    mask[STAGED_NOISE_DEFAULT] = 32'h0000_FFFF;
    mask[STAGED_SHADOW_BASELINE] = 32'h0000_3FFF;
    mask[STAGED_EDGE_LEFT_0] = 32'hFFFF_FFFF;
    mask[STAGED_EDGE_LEFT_1] = 32'hFFFF_FFFF;
    mask[STAGED_EDGE_RIGHT_0] = 32'hFFFF_FFFF;
    mask[STAGED_EDGE_RIGHT_1] = 32'hFFFF_FFFF;
    mask[STAGED_TP_CTRL] = 32'h0000_0071;
    mask[STAGED_TP_THRESHOLD] = 32'h0000_0FFF;
    mask[STAGED_OF_CTRL] = 32'h0000_0003;
    return mask;
  endfunction

  function automatic staged_words_t staged_reset_value();
    staged_words_t value = '0;
    value[STAGED_ORBIT_LEN] = 32'(ORBIT_LEN_RESET);
    value[STAGED_LATENCY] = 32'(LATENCY_DEPTH);
    value[STAGED_WINDOW] = 32'h0000_0024;  // W_MINUS_1 4, OFFSET 2
    value[STAGED_TRIGGER] = 32'd1;
    value[STAGED_CAL] = 32'h0000_0400;  // GATE 4
    value[STAGED_SAT_LEVEL] = 32'd16383;
    value[STAGED_PILEUP] = 32'd1000;
    value[STAGED_PEDESTAL] = 32'd8;
    value[STAGED_NOISE_DEFAULT] = 32'd1024;
    value[STAGED_SHADOW_BASELINE] = 32'd400;
    value[STAGED_TP_THRESHOLD] = 32'(TP_THRESHOLD_RESET);
    return value;
  endfunction

  localparam staged_words_t STAGED_MASK = staged_field_mask();
  localparam staged_words_t STAGED_RESET = staged_reset_value();

  // ACTIVE GROUPS
  typedef struct packed {
    logic [SAMPLE_W-1:0]        sat_level;
    logic [SAMPLE_W-1:0]        pileup_step;
    logic [PILEUP_WINDOW_W-1:0] pileup_window;
    logic [SAMPLE_W-1:0]        shadow_baseline;
  } front_cfg_t;

  typedef struct packed {
    logic                 peak_only;
    logic [MIN_TOT_W-1:0] min_tot;
  } hit_cfg_t;

  typedef struct packed {
    logic [EDGE_W-1:0][EDGE_SEL_W-1:0] left_sel;
    logic [EDGE_W-1:0][EDGE_SEL_W-1:0] right_sel;
  } edge_cfg_t;

  typedef struct packed {
    logic [K_W-1:0]     ped_k;
    logic [DECIM_W-1:0] ped_decim;
    logic [NOISE_W-1:0] noise_default;
  } ped_cfg_t;

  // Each group takes its own fields out of the whole staged set.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic trig_cfg_t trig_from_words(input staged_words_t words);
    trig_cfg_t trig;
    trig.orbit_len = words[STAGED_ORBIT_LEN][BCID_W-1:0];
    trig.bcid_preset = words[STAGED_BCID_PRESET][BCID_W-1:0];
    trig.latency = words[STAGED_LATENCY][LATENCY_W-1:0];
    trig.window_m1 = words[STAGED_WINDOW][2:0];
    trig.offset_mag = words[STAGED_WINDOW][6:4];
    trig.keep_all = words[STAGED_WINDOW][8];
    trig.min_spacing = words[STAGED_TRIGGER][SPACING_W-1:0];
    trig.cal_delay = words[STAGED_CAL][7:0];
    trig.cal_gate_len = words[STAGED_CAL][11:8];
    trig.ped_decim = words[STAGED_PEDESTAL][6:4];
    trig.tp_enable = words[STAGED_TP_CTRL][0];
    trig.of_enable = words[STAGED_OF_CTRL][0];
    trig.of_records_only = words[STAGED_OF_CTRL][1];
    return trig;
  endfunction

  function automatic front_cfg_t front_from_words(input staged_words_t words);
    front_cfg_t front;
    front.sat_level = words[STAGED_SAT_LEVEL][SAMPLE_W-1:0];
    front.pileup_step = words[STAGED_PILEUP][SAMPLE_W-1:0];
    front.pileup_window = words[STAGED_PILEUP][19:16];
    front.shadow_baseline = words[STAGED_SHADOW_BASELINE][SAMPLE_W-1:0];
    return front;
  endfunction

  function automatic hit_cfg_t hit_from_words(input staged_words_t words);
    hit_cfg_t hit;
    hit.peak_only = words[STAGED_HIT_OPTIONS][0];
    hit.min_tot = words[STAGED_HIT_OPTIONS][5:4];
    return hit;
  endfunction

  function automatic edge_cfg_t edge_from_words(input staged_words_t words);
    edge_cfg_t edge_cfg;
    edge_cfg.left_sel = {words[STAGED_EDGE_LEFT_1], words[STAGED_EDGE_LEFT_0]};
    edge_cfg.right_sel = {words[STAGED_EDGE_RIGHT_1], words[STAGED_EDGE_RIGHT_0]};
    return edge_cfg;
  endfunction

  function automatic ped_cfg_t ped_from_words(input staged_words_t words);
    ped_cfg_t ped;
    ped.ped_k = words[STAGED_PEDESTAL][3:0];
    ped.ped_decim = words[STAGED_PEDESTAL][6:4];
    ped.noise_default = words[STAGED_NOISE_DEFAULT][NOISE_W-1:0];
    return ped;
  endfunction

  function automatic tp_cfg_t tp_code_from_words(input staged_words_t words);
    tp_cfg_t tp_code;
    tp_code.shift = words[STAGED_TP_CTRL][6:4];
    return tp_code;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int NUM_GROUPS = 9;
  localparam int GROUP_VECTOR_W = 128;
  localparam int GROUP_INDEX_W = 4;
  localparam int GROUP_TRIG = 0;
  localparam int GROUP_FRONT = 1;
  localparam int GROUP_HIT = 2;
  localparam int GROUP_EDGE = 3;
  localparam int GROUP_KEEP = 4;
  localparam int GROUP_PED = 5;
  localparam int GROUP_MODE = 6;
  localparam int GROUP_TP_QUALIFY = 7;
  localparam int GROUP_TP_CODE = 8;
  localparam int GROUP_WIDTH[NUM_GROUPS] = '{
      $bits(trig_cfg_t),
      $bits(front_cfg_t),
      $bits(hit_cfg_t),
      $bits(edge_cfg_t),
      1,
      $bits(ped_cfg_t),
      $bits(run_mode_e),
      TP_THRESHOLD_W,
      $bits(tp_cfg_t)
  };
  localparam int GROUP_STAGE[NUM_GROUPS] = '{0, 0, 1, 2, 6, 7, 0, 0, 0};

  typedef logic [NUM_GROUPS-1:0][GROUP_VECTOR_W-1:0] group_vectors_t;

  function automatic group_vectors_t groups_from_words(input staged_words_t words);
    group_vectors_t vectors = '0;
    vectors[GROUP_TRIG] = GROUP_VECTOR_W'(trig_from_words(words));
    vectors[GROUP_FRONT] = GROUP_VECTOR_W'(front_from_words(words));
    vectors[GROUP_HIT] = GROUP_VECTOR_W'(hit_from_words(words));
    vectors[GROUP_EDGE] = GROUP_VECTOR_W'(edge_from_words(words));
    vectors[GROUP_KEEP] = GROUP_VECTOR_W'(words[STAGED_WINDOW][8]);
    vectors[GROUP_PED] = GROUP_VECTOR_W'(ped_from_words(words));
    vectors[GROUP_TP_QUALIFY] = GROUP_VECTOR_W'(words[STAGED_TP_THRESHOLD][TP_THRESHOLD_W-1:0]);
    vectors[GROUP_TP_CODE] = GROUP_VECTOR_W'(tp_code_from_words(words));
    return vectors;
  endfunction

  localparam group_vectors_t GROUP_RESET = groups_from_words(STAGED_RESET);


  // STAGED COPY
  staged_words_t         staged_q;
  logic [NUM_STAGED-1:0] dirty_q;
  logic                  staged_clk;
  logic                  dirty_clk;

  dky_clock_gate u_staged_gate (
    .clk       (clk),
    .cg_enable (cfg_glb_write),
    .test_mode (test_mode),
    .gated_clk (staged_clk)
  );

  dky_clock_gate u_dirty_gate (
    .clk       (clk),
    .cg_enable (cfg_glb_write || cfg_glb_commit_done),
    .test_mode (test_mode),
    .gated_clk (dirty_clk)
  );

  for (genvar index = 0; index < NUM_STAGED; index++) begin : g_staged
    logic staged_write;

    assign staged_write = cfg_glb_write && (cfg_glb_index == GLOBAL_INDEX_W'(index));

    dky_cfg_staged #(
      .WIDTH       (WORD_W),
      .FIELD_MASK  (STAGED_MASK[index]),
      .RESET_VALUE (STAGED_RESET[index])
    ) u_word (
      .staged_clk         (staged_clk),
      .dirty_clk          (dirty_clk),
      .rst_n              (rst_n),
      .staged_write       (staged_write),
      .staged_wdata       (cfg_glb_wdata),
      .staged_byte_mask   (cfg_glb_byte_mask),
      .staged_commit_done (cfg_glb_commit_done),
      .staged_value       (staged_q[index]),
      .staged_dirty       (dirty_q[index])
    );
  end

  // Padded to a power of two, so that an index never runs past the end
  logic [2**GLOBAL_INDEX_W-1:0][WORD_W-1:0] staged_padded;

  assign staged_padded = (2**GLOBAL_INDEX_W * WORD_W)'(staged_q);
  assign glb_cfg_staged_value = staged_padded[cfg_glb_index];

  // TRIPLICATED ACTIVE COPIES
  staged_words_t        dirty_words;
  /* verilator lint_off UNUSEDSIGNAL */  // padded to the widest group
  group_vectors_t       group_staged;
  group_vectors_t       group_dirty;
  group_vectors_t       group_voted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_GROUPS-1:0] group_load;
  logic [NUM_GROUPS-1:0] group_scrub;
  logic [NUM_GROUPS-1:0] group_mismatch;
  logic [NUM_GROUPS-1:0][2:0] group_copy_write;
  logic [2:0]            copy_clk;
  logic [GROUP_INDEX_W-1:0] scrub_index_q;

  for (genvar index = 0; index < NUM_STAGED; index++) begin : g_dirty_words
    assign dirty_words[index] = {WORD_W{dirty_q[index]}};
  end

  always_comb begin
    group_staged = groups_from_words(staged_q);
    group_dirty = groups_from_words(dirty_words);
    group_staged[GROUP_MODE] = GROUP_VECTOR_W'(cfg_glb_mode_value);
    group_dirty[GROUP_MODE] = '1;
  end

  dky_tmr_copy_gates #(
    .NUM_REGS (NUM_GROUPS)
  ) u_copy_gates (
    .clk            (clk),
    .test_mode      (test_mode),
    .tmr_copy_write (group_copy_write),
    .tmr_copy_clk   (copy_clk)
  );

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    localparam int WIDTH = GROUP_WIDTH[group];
    logic [WIDTH-1:0] load_value;
    logic [WIDTH-1:0] voted;

    if (group == GROUP_MODE) begin : g_immediate
      assign group_load[group] = cfg_glb_mode_write;
    end else begin : g_staged_load
      assign group_load[group] = cfg_glb_commit_stage[GROUP_STAGE[group]]
          && (group_dirty[group] != '0);
    end

    assign load_value = (group_staged[group][WIDTH-1:0] & group_dirty[group][WIDTH-1:0])
        | (voted & ~group_dirty[group][WIDTH-1:0]);
    assign group_scrub[group] = (scrub_index_q == GROUP_INDEX_W'(group));
    assign group_voted[group] = GROUP_VECTOR_W'(voted);

    dky_tmr_reg #(
      .WIDTH       (WIDTH),
      .RESET_VALUE (GROUP_RESET[group][WIDTH-1:0])
    ) u_tmr (
      .clk            (clk),
      .tmr_copy_clk   (copy_clk),
      .rst_n          (rst_n),
      .tmr_load       (group_load[group]),
      .tmr_load_value (load_value),
      .tmr_scrub      (group_scrub[group]),
      .tmr_voted      (voted),
      .tmr_mismatch   (group_mismatch[group]),
      .tmr_copy_write (group_copy_write[group])
    );
  end

  // SCRUBBER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_index_q <= '0;
    end else begin
      scrub_index_q <= (scrub_index_q == GROUP_INDEX_W'(NUM_GROUPS - 1))
          ? '0
          : scrub_index_q + 1'b1;
    end
  end

  assign glb_cfg_tmr_corrected = |(group_scrub & group_mismatch & ~group_load);

  // ACTIVE OUTPUTS
  front_cfg_t front_active;
  hit_cfg_t   hit_active;
  edge_cfg_t  edge_active;
  ped_cfg_t   ped_active;

  assign cfg_tt_trig = trig_cfg_t'(group_voted[GROUP_TRIG][$bits(trig_cfg_t)-1:0]);
  assign front_active = front_cfg_t'(group_voted[GROUP_FRONT][$bits(front_cfg_t)-1:0]);
  assign hit_active = hit_cfg_t'(group_voted[GROUP_HIT][$bits(hit_cfg_t)-1:0]);
  assign edge_active = edge_cfg_t'(group_voted[GROUP_EDGE][$bits(edge_cfg_t)-1:0]);
  assign ped_active = ped_cfg_t'(group_voted[GROUP_PED][$bits(ped_cfg_t)-1:0]);
  assign cfg_all_mode = run_mode_e'(group_voted[GROUP_MODE][$bits(run_mode_e)-1:0]);
  assign cfg_tp_cfg = tp_cfg_t'(group_voted[GROUP_TP_CODE][$bits(tp_cfg_t)-1:0]);

  always_comb begin
    cfg_all_global.sat_level = front_active.sat_level;
    cfg_all_global.pileup_step = front_active.pileup_step;
    cfg_all_global.pileup_window = front_active.pileup_window;
    cfg_all_global.shadow_baseline = front_active.shadow_baseline;
    cfg_all_global.peak_only = hit_active.peak_only;
    cfg_all_global.min_tot = hit_active.min_tot;
    cfg_all_global.ped_k = ped_active.ped_k;
    cfg_all_global.ped_decim = ped_active.ped_decim;
    cfg_all_global.noise_default = ped_active.noise_default;
    cfg_all_global.keep_all = group_voted[GROUP_KEEP][0];
    cfg_all_global.tp_threshold = group_voted[GROUP_TP_QUALIFY][TP_THRESHOLD_W-1:0];
    cfg_all_global.edge_left_sel = edge_active.left_sel;
    cfg_all_global.edge_right_sel = edge_active.right_sel;
  end


endmodule
