// Per-slot history of records, y and over bits, and the buffer-word packer of one lane.
module dky_lane_history
  import dky_pkg::*;
#(
  parameter int  NUM_CHANNELS = 128,
  parameter int  LANE_INDEX   = 0,
  localparam int XING_W       = 4
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      test_mode,
  input  logic [PHASE_W-1:0]        pl_hist_phase,
  input  logic                      pl_hist_realign,
  input  logic [XING_W-1:0]         lane_hist_xing,
  // record, at the slot's first lane cycle
  input  logic                      lane_hist_valid,
  input  logic [SLOT_W-1:0]         lane_hist_slot,
  input  record_t                   lane_hist_record,
  input  logic                      lane_hist_masked,
  input  logic                      lane_hist_prime,
  input  logic                      lane_hist_restart,
  // physics slots skipped in the current and previous crossings, and in the one
  // whose over bit is written in this cycle
  input  logic [1:0]                lane_hist_skip,
  input  logic                      lane_hist_over_skip,
  // filter output
  input  logic                      pz_hist_valid,
  input  logic [SLOT_W-1:0]         pz_hist_slot,
  input  logic [Y_W-1:0]            pz_hist_y,
  input  logic                      lane_hist_y_start,    // acquisition start of the crossing
  input  logic                      lane_hist_y_restart,  // return outside acquisition
  // hit finder output
  input  logic                      hf_hist_valid,
  input  logic                      hf_hist_over,
  // pedestal update of the next cycle
  output logic [SLOT_W-1:0]         hist_lane_upd_slot,
  output logic                      hist_lane_upd_late,
  output logic [Y_W-1:0]            hist_lane_upd_y,
  output logic                      hist_lane_upd_prime,
  output logic                      hist_lane_upd_restart,
  output logic                      hist_lane_upd_start,
  output logic                      hist_lane_upd_saturated,
  output logic                      hist_lane_upd_masked,
  output logic [4:0]                hist_lane_upd_over,
  // primes and returns of the slots that a realignment drops
  output logic [SLOTS_PER_LANE-1:0] hist_lane_prime_drop,
  output logic [SLOTS_PER_LANE-1:0] hist_lane_restart_drop,
  // loads and noise restarts among the updates that a realignment cuts; work of
  // the early and late crossings, and whether their physics slots were skipped
  input  logic [1:0]                lane_hist_upd_work,
  input  logic [1:0]                lane_hist_upd_skip,
  output logic [SLOTS_PER_LANE-1:0] hist_lane_load_cut,
  output logic [SLOTS_PER_LANE-1:0] hist_lane_restart_cut,
  output logic [SLOTS_PER_LANE-1:0] hist_lane_start_cut,
  // buffer words
  input  logic                      lane_hist_write,
  input  logic                      lane_hist_back_end,
  input  logic                      lane_hist_keep_all,
  input  logic [SLOTS_PER_LANE-1:0] nk_hist_keep,
  output lb_write_t                 hist_lb_write
);

  localparam int NUM_LANES = num_lanes(NUM_CHANNELS);
  localparam int NUM_SLOTS = num_slots(NUM_CHANNELS);
  localparam int ENTRIES = 8;  // crossings t .. t+7 of a slot
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int OVER_ENTRIES = 9;  // over(t-2) is still read after over(t+6) is written
  localparam int OVER_INDEX_W = $clog2(OVER_ENTRIES);
  localparam int OVER_WINDOW = 2;
  localparam int EARLY_UPDATE_PHASE = PHASE_LAST - 5;  // first prepare phase inside P(t+7)
  localparam int FIRST_LATE_SLOT = SLOTS_PER_LANE - EARLY_UPDATE_PHASE;
  localparam int SLOTS_PER_WORD = LB_DATA_W / RECORD_W;
  localparam int KEEP_LSB = (SLOTS_PER_LANE - 2 * SLOTS_PER_WORD) * RECORD_W;

  function automatic logic slot_used(input int slot);
    int gslot;
    gslot = slot * NUM_LANES + LANE_INDEX;
    return gslot < NUM_CHANNELS || gslot >= NUM_SLOTS - NUM_SHADOW;
  endfunction

  function automatic logic slot_physics(input int slot);
    return slot * NUM_LANES + LANE_INDEX < NUM_CHANNELS;
  endfunction

  // Crossing of a slot whose work lands in this cycle: a slot at or ahead of
  // the phase started in the previous period
  function automatic logic [XING_W-1:0] work_xing(
    input logic [XING_W-1:0] xing, input logic [PHASE_W-1:0] phase, input logic [SLOT_W-1:0] slot);
    return xing - XING_W'(phase <= PHASE_W'(slot));
  endfunction

  // Over entry of the crossing that lies back crossings before the current one
  function automatic logic [OVER_INDEX_W-1:0] over_entry(
    input logic [OVER_INDEX_W-1:0] base, input logic [OVER_INDEX_W-1:0] back);
    return (base >= back) ? base - back : base + OVER_INDEX_W'(OVER_ENTRIES) - back;
  endfunction

  // STORAGE
  record_t [SLOTS_PER_LANE-1:0][ENTRIES-1:0]         record_mem;
  logic [SLOTS_PER_LANE-1:0][ENTRIES-1:0]            masked_mem;
  logic [SLOTS_PER_LANE-1:0][ENTRIES-1:0]            prime_mem;
  logic [SLOTS_PER_LANE-1:0][ENTRIES-1:0][Y_W-1:0]   y_mem;
  logic [SLOTS_PER_LANE-1:0][ENTRIES-1:0]            y_start_mem;
  logic [SLOTS_PER_LANE-1:0][ENTRIES-1:0]            y_restart_mem;
  logic [SLOTS_PER_LANE-1:0][OVER_ENTRIES-1:0]       over_mem;
  logic [SLOTS_PER_LANE-1:0]                         record_clock_enable;
  logic [SLOTS_PER_LANE-1:0]                         y_clock_enable;
  logic [SLOTS_PER_LANE-1:0]                         over_clock_enable;

  logic [XING_W-1:0] record_xing;
  logic [XING_W-1:0] y_xing;
  logic [XING_W-1:0] xing_prev;
  logic [XING_W-1:0] cut_early_xing;
  logic [XING_W-1:0] cut_late_xing;
  logic [XING_W-1:0] upd_xing;

  logic [SLOT_W-1:0]       over_slot;
  logic [OVER_INDEX_W-1:0] over_write_entry;

  // over(t) of slot s arrives at phase s - 1, whether or not the crossing was processed
  assign over_slot = (pl_hist_phase >= PHASE_W'(PHASE_LAST)) ? '0 : SLOT_W'(pl_hist_phase + 1'b1);
  assign record_xing = work_xing(lane_hist_xing, pl_hist_phase, lane_hist_slot);
  assign y_xing = work_xing(lane_hist_xing, pl_hist_phase, pz_hist_slot);

  // Records and y need only the low bits of the crossing number
  // verilator lint_off UNUSEDSIGNAL
  logic unused_xing;
  assign unused_xing = ^{
    record_xing[XING_W-1:ENTRY_W],
    y_xing[XING_W-1:ENTRY_W],
    xing_prev[XING_W-1:ENTRY_W],
    cut_early_xing[XING_W-1:ENTRY_W],
    cut_late_xing[XING_W-1:ENTRY_W],
    upd_xing[XING_W-1:ENTRY_W]
  };
  // verilator lint_on UNUSEDSIGNAL

  // OVER ENTRY COUNT
  // The lane's crossing count wraps at 16, not at a multiple of nine, so the
  // entry of the current crossing is counted here. It falls behind while the
  // lane clock is stopped. That only renames the entries, because the lane
  // treats the over bits of the crossings before a stop as stale.
  logic                    over_xing_lsb_q;
  logic [OVER_INDEX_W-1:0] over_base_q;
  logic                    over_advance;
  logic [OVER_INDEX_W-1:0] over_base;

  assign over_advance = lane_hist_xing[0] != over_xing_lsb_q;
  assign over_base = !over_advance ? over_base_q
                   : (over_base_q == OVER_INDEX_W'(OVER_ENTRIES - 1)) ? '0 : over_base_q + 1'b1;

  logic over_count_clk;

  dky_clock_gate u_over_count_gate (
    .clk       (clk),
    .cg_enable (over_advance),
    .test_mode (test_mode),
    .gated_clk (over_count_clk)
  );

  always_ff @(posedge over_count_clk or negedge rst_n) begin
    if (!rst_n) begin
      over_xing_lsb_q <= 1'b0;
      over_base_q <= '0;
    end else if (over_advance) begin
      over_xing_lsb_q <= lane_hist_xing[0];
      over_base_q <= over_base;
    end
  end

  assign over_write_entry =
    over_entry(over_base, OVER_INDEX_W'(pl_hist_phase <= PHASE_W'(over_slot)));

  // DROP AT REALIGNMENT
  // The cut crossing n is marked masked in every slot, and so is crossing n - 1
  // in the slots still in flight from it. Their over bits that the cut period
  // would have written are cleared, so that no stale bit reaches a gate window.
  assign xing_prev = lane_hist_xing - 1'b1;

  // Updates prepared from the strobe cycle on are never made, so a prime among
  // them is reported as a cut load
  assign cut_early_xing = lane_hist_xing - XING_W'(D_GATE);
  assign cut_late_xing = lane_hist_xing - XING_W'(D_GATE + 1);

  for (genvar slot = 0; slot < SLOTS_PER_LANE; slot++) begin : g_slot
    if (slot_used(slot)) begin : g_used
      logic drop_current;
      logic drop_prev;
      logic drop_over_current;
      logic record_slot_write;
      logic y_slot_write;
      logic over_slot_write;
      logic record_clk;
      logic y_clk;
      logic over_clk;
      record_t [ENTRIES-1:0]          bank_record;
      logic [ENTRIES-1:0]             bank_masked;
      logic [ENTRIES-1:0]             bank_prime;
      logic [ENTRIES-1:0]             bank_restart;
      logic [ENTRIES-1:0][Y_W-1:0]    bank_y;
      logic [ENTRIES-1:0]             bank_y_start;
      logic [ENTRIES-1:0]             bank_y_restart;
      logic [OVER_ENTRIES-1:0]        bank_over;

      // Each bank of the slot is clocked only in the cycle of its own phase
      assign record_slot_write = lane_hist_valid && (lane_hist_slot == SLOT_W'(slot));
      assign y_slot_write = pz_hist_valid && (pz_hist_slot == SLOT_W'(slot));
      assign over_slot_write = over_slot == SLOT_W'(slot);
      assign drop_current = pl_hist_realign && int'(pl_hist_phase) > slot;
      assign drop_prev = pl_hist_realign && slot > int'(pl_hist_phase) + 1;
      assign drop_over_current = pl_hist_realign && slot == 0;

      // The record of slot p - 1 (slot 10 at p = 0) arrives in the strobe cycle
      // itself. Its entry still holds the prime of the crossing eight back, so
      // the prime is taken from the record being written. The entry of a skipped
      // crossing was not written and holds no prime.
      logic       prime_current;
      logic       prime_prev;
      logic       restart_current;
      logic       restart_prev;

      if (slot_physics(slot)) begin : g_physics
        assign prime_current = (record_slot_write && record_xing == lane_hist_xing)
          ? lane_hist_prime : bank_prime[lane_hist_xing[ENTRY_W-1:0]] && !lane_hist_skip[0];
        assign prime_prev = (record_slot_write && record_xing == xing_prev)
          ? lane_hist_prime : bank_prime[xing_prev[ENTRY_W-1:0]] && !lane_hist_skip[1];
        assign restart_current = (record_slot_write && record_xing == lane_hist_xing)
          ? lane_hist_restart : bank_restart[lane_hist_xing[ENTRY_W-1:0]] && !lane_hist_skip[0];
        assign restart_prev = (record_slot_write && record_xing == xing_prev)
          ? lane_hist_restart : bank_restart[xing_prev[ENTRY_W-1:0]] && !lane_hist_skip[1];
        assign over_clock_enable[slot] = (over_slot_write && !lane_hist_over_skip)
                                      || drop_prev || drop_over_current;
      end else begin : g_shadow
        assign prime_current = (record_slot_write && record_xing == lane_hist_xing)
          ? lane_hist_prime : bank_prime[lane_hist_xing[ENTRY_W-1:0]];
        assign prime_prev = (record_slot_write && record_xing == xing_prev)
          ? lane_hist_prime : bank_prime[xing_prev[ENTRY_W-1:0]];
        assign restart_current = (record_slot_write && record_xing == lane_hist_xing)
          ? lane_hist_restart : bank_restart[lane_hist_xing[ENTRY_W-1:0]];
        assign restart_prev = (record_slot_write && record_xing == xing_prev)
          ? lane_hist_restart : bank_restart[xing_prev[ENTRY_W-1:0]];
        assign over_clock_enable[slot] = over_slot_write || drop_prev || drop_over_current;
      end

      // WRITTEN FLAG
      // A crossing in which a gated lane or an OFF crossing gave the slot no
      // record leaves its entry with the bits of a crossing eight or more back.
      // The flag tells whether the entry of the slot's latest record phase holds
      // that crossing, and a realignment drops a prime or a return only from
      // such an entry. The entries are empty from reset, which is right for
      // every crossing before the first record, so the flag starts set. It is
      // clocked with the record bank, which stays shut for a physics slot of a
      // skipped crossing, so there the skip bits mask the entry. Once crossing
      // c - 7 had no work the lane clock may stop, so a skipped crossing then
      // clears the flag as well, and no flag outlives a stop.
      localparam int RECORD_SKIP = (slot == SLOTS_PER_LANE - 1) ? 1 : 0;  // slot 10 at phase 0

      logic record_phase;
      logic skip_hold;
      logic written_enable;
      logic written_q;
      logic entry_written;

      assign record_phase = pl_hist_phase == PHASE_W'((slot + 1) % SLOTS_PER_LANE);
      assign skip_hold = slot_physics(slot) && lane_hist_skip[RECORD_SKIP] && lane_hist_upd_work[0];
      assign written_enable = record_phase && !skip_hold;
      assign entry_written = record_slot_write || (written_q && !record_phase);

      always_ff @(posedge record_clk or negedge rst_n) begin
        if (!rst_n) begin
          written_q <= 1'b1;
        end else if (written_enable) begin
          written_q <= record_slot_write;
        end
      end

      assign hist_lane_prime_drop[slot] = entry_written
        && ((drop_current && prime_current) || (drop_prev && prime_prev));
      assign hist_lane_restart_drop[slot] = entry_written
        && ((drop_current && restart_current) || (drop_prev && restart_prev));

      if (slot < FIRST_LATE_SLOT) begin : g_cut_early
        logic cut_here;

        assign cut_here = pl_hist_realign && int'(pl_hist_phase) <= slot + EARLY_UPDATE_PHASE
          && lane_hist_upd_work[0] && !(slot_physics(slot) && lane_hist_upd_skip[0]);
        assign hist_lane_load_cut[slot] = cut_here && bank_prime[cut_early_xing[ENTRY_W-1:0]];
        assign hist_lane_restart_cut[slot] = cut_here && bank_y_restart[cut_early_xing[ENTRY_W-1:0]];
        assign hist_lane_start_cut[slot] = cut_here && bank_y_start[cut_early_xing[ENTRY_W-1:0]];
      end else begin : g_cut_late
        logic cut_here;

        assign cut_here = pl_hist_realign && int'(pl_hist_phase) <= slot - FIRST_LATE_SLOT
          && lane_hist_upd_work[1] && !(slot_physics(slot) && lane_hist_upd_skip[1]);
        assign hist_lane_load_cut[slot] = cut_here && bank_prime[cut_late_xing[ENTRY_W-1:0]];
        assign hist_lane_restart_cut[slot] = cut_here && bank_y_restart[cut_late_xing[ENTRY_W-1:0]];
        assign hist_lane_start_cut[slot] = cut_here && bank_y_start[cut_late_xing[ENTRY_W-1:0]];
      end

      assign record_clock_enable[slot] = record_slot_write || pl_hist_realign || written_enable;
      assign y_clock_enable[slot] = y_slot_write;

      dky_clock_gate u_record_gate (
        .clk       (clk),
        .cg_enable (record_clock_enable[slot]),
        .test_mode (test_mode),
        .gated_clk (record_clk)
      );

      dky_clock_gate u_y_gate (
        .clk       (clk),
        .cg_enable (y_clock_enable[slot]),
        .test_mode (test_mode),
        .gated_clk (y_clk)
      );

      logic flag_clk;

      dky_clock_gate u_flag_gate (
        .clk       (clk),
        .cg_enable (y_slot_write || pl_hist_realign),
        .test_mode (test_mode),
        .gated_clk (flag_clk)
      );

      dky_clock_gate u_over_gate (
        .clk       (clk),
        .cg_enable (over_clock_enable[slot]),
        .test_mode (test_mode),
        .gated_clk (over_clk)
      );

      for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
        logic record_write;
        logic drop_write;
        logic y_write;

        assign record_write = record_slot_write && (record_xing[ENTRY_W-1:0] == ENTRY_W'(entry));
        assign drop_write = (pl_hist_realign && lane_hist_xing[ENTRY_W-1:0] == ENTRY_W'(entry))
                         || (drop_prev && xing_prev[ENTRY_W-1:0] == ENTRY_W'(entry));
        assign y_write = y_slot_write && (y_xing[ENTRY_W-1:0] == ENTRY_W'(entry));

        always_ff @(posedge record_clk or negedge rst_n) begin
          if (!rst_n) begin
            bank_record[entry] <= '0;
          end else if (record_write) begin
            bank_record[entry] <= lane_hist_record;
          end
        end

        always_ff @(posedge record_clk or negedge rst_n) begin
          if (!rst_n) begin
            bank_masked[entry] <= 1'b1;
            bank_prime[entry] <= 1'b0;
            bank_restart[entry] <= 1'b0;
          end else if (drop_write) begin
            bank_masked[entry] <= 1'b1;
            bank_prime[entry] <= 1'b0;
            bank_restart[entry] <= 1'b0;
          end else if (record_write) begin
            bank_masked[entry] <= lane_hist_masked;
            bank_prime[entry] <= lane_hist_prime;
            bank_restart[entry] <= lane_hist_restart;
          end
        end

        always_ff @(posedge y_clk or negedge rst_n) begin
          if (!rst_n) begin
            bank_y[entry] <= '0;
          end else if (y_write) begin
            bank_y[entry] <= pz_hist_y;
          end
        end

        // Start and return bits leave with y and are cleared with a dropped record
        always_ff @(posedge flag_clk or negedge rst_n) begin
          if (!rst_n) begin
            bank_y_start[entry] <= 1'b0;
            bank_y_restart[entry] <= 1'b0;
          end else if (drop_write) begin
            bank_y_start[entry] <= 1'b0;
            bank_y_restart[entry] <= 1'b0;
          end else if (y_write) begin
            bank_y_start[entry] <= lane_hist_y_start;
            bank_y_restart[entry] <= lane_hist_y_restart;
          end
        end
      end

      // Every crossing writes its over bit, so stale bits never reach the window.
      // A skipped crossing leaves the bits of physics slots unwritten, and the
      // lane masks them in the window.
      for (genvar entry = 0; entry < OVER_ENTRIES; entry++) begin : g_over
        logic over_write;
        logic over_clear;

        assign over_write = over_slot_write && (over_write_entry == OVER_INDEX_W'(entry));
        assign over_clear =
          (drop_prev && over_entry(over_base, OVER_INDEX_W'(1)) == OVER_INDEX_W'(entry))
          || (drop_over_current && over_base == OVER_INDEX_W'(entry));

        always_ff @(posedge over_clk or negedge rst_n) begin
          if (!rst_n) begin
            bank_over[entry] <= 1'b0;
          end else if (over_clear) begin
            bank_over[entry] <= 1'b0;
          end else if (over_write) begin
            bank_over[entry] <= hf_hist_valid && hf_hist_over;
          end
        end
      end

      assign record_mem[slot] = bank_record;
      assign masked_mem[slot] = bank_masked;
      assign prime_mem[slot] = bank_prime;
      assign y_mem[slot] = bank_y;
      assign y_start_mem[slot] = bank_y_start;
      assign y_restart_mem[slot] = bank_y_restart;
      assign over_mem[slot] = bank_over;
    end else begin : g_unused
      assign hist_lane_prime_drop[slot] = 1'b0;
      assign hist_lane_restart_drop[slot] = 1'b0;
      assign hist_lane_load_cut[slot] = 1'b0;
      assign hist_lane_restart_cut[slot] = 1'b0;
      assign hist_lane_start_cut[slot] = 1'b0;
      assign record_clock_enable[slot] = 1'b0;
      assign y_clock_enable[slot] = 1'b0;
      assign over_clock_enable[slot] = 1'b0;
      assign record_mem[slot] = '0;
      assign masked_mem[slot] = '1;
      assign prime_mem[slot] = '0;
      assign y_mem[slot] = '0;
      assign y_start_mem[slot] = '0;
      assign y_restart_mem[slot] = '0;
      assign over_mem[slot] = '0;
    end
  end

  // UPDATE READ
  // The update of slot s for crossing t is prepared one cycle ahead, at phase
  // s + 5 of P(t+7) for slots 0 to 5 and at phase s - 6 of P(t+8) for the rest
  logic              upd_early;
  logic [SLOT_W-1:0] upd_slot;
  logic [ENTRY_W-1:0] upd_entry;
  logic [2**OVER_INDEX_W-1:0] upd_over_bits;  // padded to the index range

  assign upd_early = pl_hist_phase >= PHASE_W'(EARLY_UPDATE_PHASE);
  assign upd_slot = upd_early ? SLOT_W'(pl_hist_phase - PHASE_W'(EARLY_UPDATE_PHASE))
                              : SLOT_W'(pl_hist_phase + PHASE_W'(SLOTS_PER_LANE - EARLY_UPDATE_PHASE));
  assign upd_xing = lane_hist_xing - (upd_early ? XING_W'(D_GATE) : XING_W'(D_GATE + 1));
  assign upd_entry = upd_xing[ENTRY_W-1:0];

  always_comb begin
    hist_lane_upd_y = '0;
    hist_lane_upd_prime = 1'b0;
    hist_lane_upd_restart = 1'b0;
    hist_lane_upd_start = 1'b0;
    hist_lane_upd_saturated = 1'b0;
    hist_lane_upd_masked = 1'b1;
    upd_over_bits = '0;
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      if (upd_slot == SLOT_W'(slot)) begin
        hist_lane_upd_y = y_mem[slot][upd_entry];
        hist_lane_upd_prime = prime_mem[slot][upd_entry];
        hist_lane_upd_restart = y_restart_mem[slot][upd_entry];
        hist_lane_upd_start = y_start_mem[slot][upd_entry];
        hist_lane_upd_saturated = record_mem[slot][upd_entry].saturated;
        hist_lane_upd_masked = masked_mem[slot][upd_entry];
        for (int entry = 0; entry < OVER_ENTRIES; entry++) begin
          upd_over_bits[entry] = over_mem[slot][entry];
        end
      end
    end
  end

  // Bit k is over(t - 2 + k), D_GATE + 2 - k crossings back, or one more when late
  always_comb begin
    for (int offset = -OVER_WINDOW; offset <= OVER_WINDOW; offset++) begin
      hist_lane_upd_over[offset+OVER_WINDOW] = upd_over_bits[over_entry(
        over_base,
        upd_early ? OVER_INDEX_W'((D_GATE - offset) % OVER_ENTRIES)
                  : OVER_INDEX_W'((D_GATE + 1 - offset) % OVER_ENTRIES)
      )];
    end
  end

  assign hist_lane_upd_slot = upd_slot;
  assign hist_lane_upd_late = !upd_early;

  // BUFFER-WORD PACKER
  // Word w of crossing c - 6 is formed at phase 4w and presented at phase 4w + 1
  logic [ENTRY_W-1:0]        pack_entry;
  logic [1:0]                pack_word;
  logic                      pack_now;
  logic [LB_DATA_W-1:0]      pack_data;
  logic [SLOTS_PER_LANE-1:0] pack_keep;

  assign pack_entry = ENTRY_W'(lane_hist_xing - XING_W'(D_KEEP));
  assign pack_now = (pl_hist_phase == PHASE_W'(LB_WRITE_PHASE_0 - 2))
                 || (pl_hist_phase == PHASE_W'(LB_WRITE_PHASE_1 - 2))
                 || (pl_hist_phase == PHASE_W'(LB_WRITE_PHASE_2 - 2));
  assign pack_word = 2'(pl_hist_phase >> 2);

  always_comb begin
    for (int slot = 0; slot < SLOTS_PER_LANE; slot++) begin
      pack_keep[slot] = slot_used(slot) && !masked_mem[slot][pack_entry] &&
        (nk_hist_keep[slot] || lane_hist_keep_all);
    end
  end

  always_comb begin
    pack_data = '0;
    for (int index = 0; index < SLOTS_PER_WORD; index++) begin
      if (pack_word == 2'd0) begin
        pack_data[index*RECORD_W+:RECORD_W] = record_mem[index][pack_entry];
      end else if (pack_word == 2'd1) begin
        pack_data[index*RECORD_W+:RECORD_W] = record_mem[SLOTS_PER_WORD+index][pack_entry];
      end else if (2 * SLOTS_PER_WORD + index < SLOTS_PER_LANE) begin
        pack_data[index*RECORD_W+:RECORD_W] =
          record_mem[(2 * SLOTS_PER_WORD + index) % SLOTS_PER_LANE][pack_entry];
      end
    end
    if (pack_word == 2'd2) begin
      pack_data[KEEP_LSB+:SLOTS_PER_LANE] = pack_keep;
    end
  end

  // The buffer takes words only while the back end is active, so the word
  // registers load only then and stay still in PEDESTAL. The back end flag is
  // the same in the cycle that forms a word and the cycle that presents it.
  logic                 pack_clock_enable;
  logic                 pack_clk;
  logic                 pack_valid_q;
  logic [1:0]           pack_word_q;
  logic [LB_DATA_W-1:0] pack_data_q;

  assign pack_clock_enable = pack_now && lane_hist_write && lane_hist_back_end;

  dky_clock_gate u_pack_gate (
    .clk       (clk),
    .cg_enable (pack_clock_enable),
    .test_mode (test_mode),
    .gated_clk (pack_clk)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_valid_q <= 1'b0;
    end else begin
      // A word formed in a realigning capture cycle would reach the buffer at
      // phase 0 of the new period, so it is dropped with the rest of the cut period.
      pack_valid_q <= pack_clock_enable && !pl_hist_realign;
    end
  end

  always_ff @(posedge pack_clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_word_q <= '0;
      pack_data_q <= '0;
    end else begin
      pack_word_q <= pack_word;
      pack_data_q <= pack_data;
    end
  end

  assign hist_lb_write = '{valid: pack_valid_q, word: pack_word_q, data: pack_data_q};

endmodule
