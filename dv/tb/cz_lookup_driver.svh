// Parser model driving both lookup lanes

class cz_lookup_driver;
  virtual cz_lookup_if vif;
  cz_key_source        source;
  cz_scoreboard        scoreboard;

  // Load in percent of the 15 usable cycles of each window
  int unsigned         load_percent = 100;
  int unsigned         length_min = 64;
  int unsigned         length_max = 9600;
  bit                  enabled;
  bit                  adversarial;

  // With alternate set, the adversarial lanes swap ends every window
  bit                  alternate;

  // With shared_idle set, both adversarial lanes take lane 0's idle cycle
  bit                  shared_idle;

  // Windows still to run with the lanes of no_idle_lanes busy in every cycle,
  // a protocol violation
  int unsigned         no_idle_windows;
  logic [LANES-1:0]    no_idle_lanes = 2'b01;

  // Lanes that present lookups, and with counted set, the lookups left per lane
  logic [LANES-1:0]    lane_enable = '1;
  bit                  counted;
  int unsigned         lookups_left[LANES];

  int unsigned         idle_position[LANES];
  bit                  adversarial_swap;
  bit                  window_known;
  longint unsigned     window_start;
  bit                  first_window;
  logic [TAG_W-1:0]    next_tag[LANES];
  longint unsigned     ready_cycles;
  longint unsigned     first_ready_cycle;
  longint unsigned     first_lookup_cycle;
  bit                  first_lookup_seen;

  // Lookups presented while acl_parser_ready is low, which must get no result
  bit                  valid_while_not_ready;
  longint unsigned     ignored_lookups;

  // Lookups offered after the lanes opened, and those the block refused
  // because acl_parser_ready was low. Cycles with a lookup on both lanes.
  bit                  offered_now[LANES];
  longint unsigned     offered[LANES];
  longint unsigned     refused[LANES];
  longint unsigned     both_offered_cycles;
  longint unsigned     both_taken_cycles;

  // Spacing of each lane's idle cycles while lookups run: the last idle
  // cycle, the longest gap and the gaps of 31 cycles, the widest the idle
  // rule allows
  localparam int unsigned WIDEST_GAP = 31;
  bit                  idle_known[LANES];
  longint unsigned     last_idle_cycle[LANES];
  longint unsigned     longest_idle_gap[LANES];
  longint unsigned     widest_gaps[LANES];

  // Idle cycle that opened the latest gap of 31 cycles on each lane
  bit                  gap_open_known[LANES];
  longint unsigned     gap_open_cycle[LANES];

  function new(virtual cz_lookup_if vif, cz_key_source source, cz_scoreboard scoreboard);
    this.vif = vif;
    this.source = source;
    this.scoreboard = scoreboard;
    vif.valid = '0;
    vif.key = '0;
    vif.profile = '0;
    vif.length = '0;
    vif.tag = '0;
    valid_while_not_ready = $test$plusargs("CZ_VALID_NOT_READY");
  endfunction

  // Pick where each lane's idle cycle falls in a window
  function void choose_idle();
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (adversarial) begin
        // Swapped ends put each lane's idle cycles 31 cycles apart in turn
        idle_position[lane] = (lane == 0 || shared_idle) != (alternate && adversarial_swap) ? 0 : 15;
      end else if (first_window) begin
        // Keep the first cycle of ready busy on both lanes
        idle_position[lane] = 1 + $urandom % 15;
      end else begin
        idle_position[lane] = $urandom % 16;
      end
    end
    first_window = 0;
    adversarial_swap = !adversarial_swap;
    if (no_idle_windows > 0 && enabled) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (no_idle_lanes[lane]) idle_position[lane] = 16;
      end
      no_idle_windows--;
    end
  endfunction

  function void drive(longint unsigned cycle);
    int unsigned position;
    vif.valid = '0;
    offered_now = '{default: 0};
    if (!vif.rst_n || (!vif.ready && !window_known)) begin
      window_known = 0;
      first_lookup_seen = 0;
      idle_known = '{default: 0};
      if (valid_while_not_ready && enabled) present_ignored();
      return;
    end
    if (!window_known) begin
      window_known = 1;
      window_start = cycle;
      first_window = 1;
      adversarial_swap = 0;
      first_ready_cycle = cycle;
    end

    // Keep to the window schedule once the lanes have opened, so that a
    // ready that falls refuses lookups rather than pausing the parser
    position = (cycle - window_start) % 16;
    if (position == 0) choose_idle();
    if (vif.ready) ready_cycles++;
    if (!enabled) return;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [KEY_W-1:0] key;
      logic             profile;
      if (position == idle_position[lane]) begin
        cz_coverage::get().sample_idle(lane, position);
        continue;
      end
      if (!lane_enable[lane] || (counted && lookups_left[lane] == 0)) continue;
      if (idle_position[lane] < 16) begin
        if (!cz_tb_log::chance(load_percent)) continue;
      end
      if (counted) lookups_left[lane]--;
      offered_now[lane] = 1;
      offered[lane]++;
      source.make(lane, key, profile);
      vif.valid[lane] = 1'b1;
      vif.key[lane] = key;
      vif.profile[lane] = profile;
      vif.length[lane] = cz_tb_log::range(length_min, length_max);
      vif.tag[lane] = next_tag[lane];
      next_tag[lane]++;
    end
  endfunction

  function void measure_idle(int unsigned lane, longint unsigned cycle, bit idle);
    longint unsigned gap;
    if (!idle) return;
    if (idle_known[lane]) begin
      gap = cycle - last_idle_cycle[lane];
      if (gap > longest_idle_gap[lane]) longest_idle_gap[lane] = gap;
      if (gap == WIDEST_GAP) begin
        widest_gaps[lane]++;
        gap_open_known[lane] = 1;
        gap_open_cycle[lane] = last_idle_cycle[lane];
      end
    end
    idle_known[lane] = 1;
    last_idle_cycle[lane] = cycle;
  endfunction

  // Drive rule keys on both lanes with tags the scoreboard never sees
  function void present_ignored();
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [KEY_W-1:0] key;
      logic             profile;
      source.make(lane, key, profile);
      vif.valid[lane] = 1'b1;
      vif.key[lane] = key;
      vif.profile[lane] = profile;
      vif.length[lane] = cz_tb_log::range(length_min, length_max);
      vif.tag[lane] = 16'hBAD0 + 16'(lane);
      ignored_lookups++;
    end
  endfunction

  function void sample(longint unsigned cycle);
    bit taken[LANES];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      taken[lane] = vif.rst_n && vif.ready && vif.valid[lane];
      if (offered_now[lane] && !taken[lane]) refused[lane]++;
      if (vif.rst_n && vif.ready && enabled) measure_idle(lane, cycle, !vif.valid[lane]);
      else idle_known[lane] = 0;
    end
    if (offered_now[0] && offered_now[1]) begin
      both_offered_cycles++;
      if (taken[0] && taken[1]) both_taken_cycles++;
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (vif.rst_n && vif.ready && vif.valid[lane]) begin
        if (!first_lookup_seen) begin
          first_lookup_seen = 1;
          first_lookup_cycle = cycle;
        end
        scoreboard.present(lane, cycle, vif.tag[lane], vif.key[lane], vif.profile[lane],
                           vif.length[lane], vif.epoch);
      end
    end
  endfunction
endclass
