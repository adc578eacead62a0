// AXI4 subordinate memory for the command and completion rings

class cz_axi_memory;
  typedef struct {
    longint unsigned address;
    int unsigned     beats;
    int unsigned     beat;
    longint unsigned ready_cycle;
    longint unsigned done_cycle;
    logic [1:0]      response;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strobe;
    logic         last;
    longint unsigned cycle;
  } write_beat_t;

  virtual cz_axi_if vif;

  // Host memory in 16-byte beats. A beat address is the byte address over 16.
  logic [127:0] storage[longint unsigned];
  bit           written[longint unsigned];

  // Cycle of the last read beat taken from a word and of the data beat that
  // last wrote it
  longint unsigned read_cycle[longint unsigned];
  longint unsigned write_cycle[longint unsigned];

  // Channel behaviour: ready and valid in percent of cycles, response latency
  int unsigned ready_percent = 70;
  int unsigned valid_percent = 80;
  int unsigned latency_min = 2;
  int unsigned latency_max = 24;

  // Fabric latency from +CZ_MEM_LATENCY, in cycles from a read request to
  // its first beat and from a write's last beat to its response. It replaces
  // the random latency that a test sets.
  int unsigned latency_fixed;

  // Write side from +CZ_WRITE_LATENCY and +CZ_B_DELAY: cycles from a write's
  // last beat to its response, and the least spacing of two responses
  int unsigned     write_latency;
  int unsigned     response_spacing;
  longint unsigned next_response_cycle;

  // Write bursts outstanding, the specification's limit and the completion
  // ring that bursts must coalesce in
  localparam int unsigned WRITES_LIMIT = 8;
  localparam int unsigned RECORDS_PER_BURST = 8;
  localparam int unsigned COALESCE_FROM = 4;
  longint unsigned ring_base;
  longint unsigned ring_end;

  // Error injection: the next bursts that reach into the error_span bytes
  // from error_address get error_response
  int unsigned     error_reads;
  int unsigned     error_writes;
  longint unsigned error_address;
  longint unsigned error_span = 1;
  logic [1:0]      error_response = 2'b10;
  // Put a read error on the burst's last beat alone, the earlier beats OKAY
  bit              error_last_beat;

  // Statistics
  int unsigned     reads_accepted;
  int unsigned     writes_accepted;
  int unsigned     max_reads_outstanding;
  int unsigned     errors_returned;
  longint unsigned error_burst_address;
  int unsigned     error_burst_beats;
  longint unsigned last_write_cycle;
  int unsigned     writes_outstanding;
  int unsigned     max_writes_outstanding;
  longint unsigned max_response_wait;
  int unsigned     full_bursts;
  int unsigned     coalesced_checked;
  int unsigned     coalesced_at_four;
  int unsigned     full_at_four;

  // Read bursts whose ARVALID rose, read beats taken, and the cycle of the
  // last write response taken
  int unsigned     read_rises;
  int unsigned     read_beats;
  longint unsigned response_cycle;
  longint unsigned last_rise_cycle;

  // With resume_watch set, the next read burst must start at resume_address
  // with no earlier read burst left to drain
  bit              resume_watch;
  longint unsigned resume_address;
  longint unsigned resume_cycle;
  int unsigned     resume_beats;

  // With hold_responses set, write responses wait for release_cycle, and a
  // response that is ready then is presented in exactly that cycle
  bit              hold_responses;
  longint unsigned release_cycle;

  // With hold_reads set, read data waits for read_release_cycle and then
  // goes out in every cycle. last_beat_cycle is the cycle of the last RLAST
  // taken.
  bit              hold_reads;
  longint unsigned read_release_cycle;
  longint unsigned last_beat_cycle;

  // With hold_beat set, the read beat of word hold_word and the beats behind
  // it wait for beat_release_cycle. The hold ends when that beat is taken.
  bit              hold_beat;
  longint unsigned hold_word;
  longint unsigned beat_release_cycle;

  burst_t          read_queue[$];
  burst_t          write_queue[$];
  write_beat_t     write_beats[$];
  burst_t          response_queue[$];
  bit              read_holding;
  bit              response_holding;

  // Previous handshake state for the stability checks
  bit              ar_waiting;
  logic [63:0]     ar_address_seen;
  logic [7:0]      ar_length_seen;
  bit              aw_waiting;
  logic [63:0]     aw_address_seen;
  bit              w_waiting;
  logic [127:0]    w_data_seen;

  function new(virtual cz_axi_if vif);
    this.vif = vif;
    if ($value$plusargs("CZ_MEM_LATENCY=%d", latency_fixed)) begin
      cz_tb_log::info($sformatf("host memory latency %0d cycles", latency_fixed));
    end
    if ($value$plusargs("CZ_WRITE_LATENCY=%d", write_latency)) begin
      cz_tb_log::info($sformatf("write response latency %0d cycles", write_latency));
    end
    if ($value$plusargs("CZ_B_DELAY=%d", response_spacing)) begin
      cz_tb_log::info($sformatf("write responses at least %0d cycles apart", response_spacing));
    end
    clear_channels();
  endfunction

  // Drop everything in flight, as the fabric does when it is reset
  function void clear_channels();
    read_queue.delete();
    write_queue.delete();
    write_beats.delete();
    response_queue.delete();
    read_holding = 0;
    response_holding = 0;
    next_response_cycle = 0;
    resume_watch = 0;
    ar_waiting = 0;
    aw_waiting = 0;
    w_waiting = 0;
    vif.arready = 1'b0;
    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.rvalid = 1'b0;
    vif.rdata = '0;
    vif.rresp = 2'b00;
    vif.rlast = 1'b0;
    vif.bvalid = 1'b0;
    vif.bresp = 2'b00;
  endfunction

  function void write_beat(longint unsigned address, logic [127:0] data);
    storage[address >> 4] = data;
  endfunction

  function logic [127:0] read_beat(longint unsigned address);
    if (storage.exists(address >> 4)) return storage[address >> 4];
    return '0;
  endfunction

  function int unsigned outstanding();
    return read_queue.size() + write_queue.size() + response_queue.size() + write_beats.size();
  endfunction

  // Read bursts accepted whose error beats have not all been sent yet
  function int unsigned read_errors_pending();
    int unsigned count;
    count = 0;
    foreach (read_queue[index]) if (read_queue[index].response != 2'b00) count++;
    return count;
  endfunction

  // Write bursts accepted whose error response has not been sent yet
  function int unsigned write_errors_pending();
    int unsigned count;
    count = 0;
    foreach (write_queue[index]) if (write_queue[index].response != 2'b00) count++;
    foreach (response_queue[index]) if (response_queue[index].response != 2'b00) count++;
    return count;
  endfunction

  function bit covers(longint unsigned address, int unsigned beats);
    return error_address < address + 16 * beats && address < error_address + error_span;
  endfunction

  // Bursts are answered in request order, each no earlier than its latency
  function int unsigned latency();
    if (latency_fixed != 0) return latency_fixed;
    return cz_tb_log::range(latency_min, latency_max);
  endfunction

  function int unsigned response_latency();
    if (write_latency != 0) return write_latency;
    return latency();
  endfunction

  function void set_completion_ring(longint unsigned base, longint unsigned bytes);
    ring_base = base;
    ring_end = base + bytes;
  endfunction

  function string latency_text();
    if (latency_fixed != 0) return $sformatf("%0d cycles", latency_fixed);
    return $sformatf("%0d to %0d cycles", latency_min, latency_max);
  endfunction

  // Drive the channel outputs for the coming clock edge
  function void drive(longint unsigned cycle);
    if (!vif.rst_n) begin
      clear_channels();
      return;
    end

    vif.arready = cz_tb_log::chance(ready_percent);
    vif.awready = cz_tb_log::chance(ready_percent);
    vif.wready = cz_tb_log::chance(ready_percent);

    // Present a read beat, holding it until taken
    if (!read_holding) begin
      vif.rvalid = 1'b0;
      if (read_queue.size() > 0 && read_queue[0].ready_cycle <= cycle) begin
        if (hold_reads) begin
          if (cycle >= read_release_cycle) present_read();
        end else if (holding_beat() && cycle < beat_release_cycle) begin
          vif.rvalid = 1'b0;
        end else if (cz_tb_log::chance(valid_percent)) begin
          present_read();
        end
      end
    end

    // Present a write response, holding it until taken
    if (!response_holding) begin
      vif.bvalid = 1'b0;
      if (response_queue.size() > 0 && response_queue[0].ready_cycle <= cycle &&
          cycle >= next_response_cycle) begin
        if (hold_responses) begin
          if (cycle == release_cycle) begin
            vif.bvalid = 1'b1;
            vif.bresp = response_queue[0].response;
          end
        end else if (cz_tb_log::chance(valid_percent)) begin
          vif.bvalid = 1'b1;
          vif.bresp = response_queue[0].response;
        end
      end
    end
  endfunction

  // The held beat is the next one to go out
  function bit holding_beat();
    if (!hold_beat || read_queue.size() == 0) return 0;
    return (read_queue[0].address >> 4) + read_queue[0].beat == hold_word;
  endfunction

  // The block has asked for the held beat and its latency has passed
  function bit held_beat_due(longint unsigned cycle);
    return holding_beat() && read_queue[0].ready_cycle <= cycle;
  endfunction

  function void present_read();
    burst_t burst;
    burst = read_queue[0];
    vif.rvalid = 1'b1;
    vif.rdata = read_beat(burst.address + 16 * burst.beat);
    vif.rresp = burst.response;
    if (error_last_beat && burst.beat != burst.beats - 1) vif.rresp = 2'b00;
    vif.rlast = burst.beat == burst.beats - 1;
  endfunction

  // Take the handshakes of the coming clock edge
  function void sample(longint unsigned cycle);
    if (!vif.rst_n) begin
      if (vif.arvalid || vif.awvalid || vif.wvalid || vif.rready || vif.bready) begin
        cz_tb_log::error("AXI manager drives valid or ready while the block is in reset");
      end
      return;
    end

    count_writes(cycle);
    watch_reads(cycle);
    check_stability();

    // Read address
    if (vif.arvalid && vif.arready) begin
      burst_t burst;
      burst.address = vif.araddr;
      burst.beats = int'(vif.arlen) + 1;
      burst.beat = 0;
      burst.ready_cycle = cycle + latency();
      burst.response = 2'b00;
      if (vif.arsize != 3'd4 || vif.arburst != 2'b01) begin
        cz_tb_log::error($sformatf("read burst at 0x%0h with size %0d burst %0d",
                                   vif.araddr, vif.arsize, vif.arburst));
      end
      if ((burst.address & 64'hF) != 0) begin
        cz_tb_log::error($sformatf("unaligned read burst at 0x%0h", burst.address));
      end
      if ((burst.address >> 12) != ((burst.address + 16 * burst.beats - 1) >> 12)) begin
        cz_tb_log::error($sformatf("read burst at 0x%0h of %0d beats crosses 4 KB",
                                   burst.address, burst.beats));
      end
      if (error_reads > 0 && covers(burst.address, burst.beats)) begin
        burst.response = error_response;
        error_burst_address = burst.address;
        error_burst_beats = burst.beats;
        error_reads--;
        errors_returned++;
      end
      read_queue.push_back(burst);
      reads_accepted++;
      if (read_queue.size() > max_reads_outstanding) max_reads_outstanding = read_queue.size();
    end

    // Read data
    if (vif.rvalid && vif.rready) begin
      read_holding = 0;
      read_beats++;
      if (vif.rlast) last_beat_cycle = cycle;
      if (holding_beat()) hold_beat = 0;
      read_cycle[(read_queue[0].address >> 4) + read_queue[0].beat] = cycle;
      read_queue[0].beat++;
      if (read_queue[0].beat == read_queue[0].beats) void'(read_queue.pop_front());
    end else begin
      read_holding = vif.rvalid;
    end

    // Write address and data
    if (vif.awvalid && vif.awready) begin
      burst_t burst;
      burst.address = vif.awaddr;
      burst.beats = int'(vif.awlen) + 1;
      burst.beat = 0;
      burst.ready_cycle = 0;
      burst.done_cycle = 0;
      burst.response = 2'b00;
      if (vif.awsize != 3'd4 || vif.awburst != 2'b01) begin
        cz_tb_log::error($sformatf("write burst at 0x%0h with size %0d burst %0d",
                                   vif.awaddr, vif.awsize, vif.awburst));
      end
      if ((burst.address >> 12) != ((burst.address + 16 * burst.beats - 1) >> 12)) begin
        cz_tb_log::error($sformatf("write burst at 0x%0h crosses 4 KB", burst.address));
      end
      if (error_writes > 0 && covers(burst.address, burst.beats)) begin
        burst.response = error_response;
        error_burst_address = burst.address;
        error_writes--;
        errors_returned++;
      end
      write_queue.push_back(burst);
      writes_accepted++;
    end
    if (vif.wvalid && vif.wready) begin
      write_beat_t beat;
      beat.data = vif.wdata;
      beat.strobe = vif.wstrb;
      beat.last = vif.wlast;
      beat.cycle = cycle;
      write_beats.push_back(beat);
    end
    commit_writes(cycle);

    // Write response
    if (vif.bvalid && vif.bready) begin
      burst_t burst;
      response_holding = 0;
      burst = response_queue.pop_front();
      response_cycle = cycle;
      if (cycle - burst.done_cycle > max_response_wait) max_response_wait = cycle - burst.done_cycle;
      next_response_cycle = cycle + response_spacing;
    end else begin
      response_holding = vif.bvalid;
    end
  endfunction

  // Store every write burst whose address and data have both arrived
  function void commit_writes(longint unsigned cycle);
    while (write_queue.size() > 0 && write_beats.size() >= write_queue[0].beats) begin
      burst_t burst;
      burst = write_queue.pop_front();
      for (int unsigned beat = 0; beat < burst.beats; beat++) begin
        write_beat_t data;
        longint unsigned word;
        data = write_beats.pop_front();
        word = (burst.address >> 4) + beat;
        if (data.last != (beat == burst.beats - 1)) begin
          cz_tb_log::error($sformatf("WLAST wrong on beat %0d of the write at 0x%0h",
                                     beat, burst.address));
        end
        if (burst.response == 2'b00) begin
          logic [127:0] value;
          value = read_beat(word << 4);
          for (int byte_index = 0; byte_index < 16; byte_index++) begin
            if (data.strobe[byte_index]) value[8*byte_index+:8] = data.data[8*byte_index+:8];
          end
          storage[word] = value;
          written[word] = 1'b1;
          write_cycle[word] = data.cycle;
          last_write_cycle = cycle;
        end
      end
      burst.ready_cycle = cycle + response_latency();
      burst.done_cycle = cycle;
      response_queue.push_back(burst);
    end
  endfunction

  // Count the write bursts outstanding in this cycle, from the rise of AWVALID
  // to the response. A response frees its place in its own cycle, so a burst
  // whose response is taken now is left out.
  function void count_writes(longint unsigned cycle);
    int unsigned open;
    int unsigned count;
    bit          rise;
    open = write_queue.size() + response_queue.size();
    if (vif.bvalid && vif.bready && open > 0) open--;
    count = open + (vif.awvalid ? 1 : 0);
    writes_outstanding = count;
    if (count > max_writes_outstanding) max_writes_outstanding = count;
    if (count > WRITES_LIMIT) begin
      cz_tb_log::error($sformatf("%0d write bursts outstanding, the limit is %0d", count, WRITES_LIMIT));
    end

    // A burst whose valid rises while COALESCE_FROM or more others are
    // outstanding must be full or end at the ring end or a 4 KB boundary.
    // The others all rose in an earlier cycle and are still unanswered, so
    // they were outstanding in the cycle before as well.
    rise = vif.awvalid && !aw_waiting;
    if (rise && ring_end != 0) begin
      longint unsigned burst_end;
      burst_end = vif.awaddr + 16 * (longint'(vif.awlen) + 1);
      if (vif.awaddr < ring_base || burst_end > ring_end) begin
        cz_tb_log::error($sformatf("write burst at 0x%0h of %0d records outside the completion ring", vif.awaddr,
                                   int'(vif.awlen) + 1));
      end
      if (int'(vif.awlen) + 1 == RECORDS_PER_BURST) full_bursts++;
      if (int'(vif.awlen) + 1 > RECORDS_PER_BURST) begin
        cz_tb_log::error($sformatf("write burst of %0d records at 0x%0h, the limit is %0d", int'(vif.awlen) + 1,
                                   vif.awaddr, RECORDS_PER_BURST));
      end
      if (open >= COALESCE_FROM) begin
        coalesced_checked++;
        if (open == COALESCE_FROM) coalesced_at_four++;
        if (open == COALESCE_FROM && int'(vif.awlen) + 1 == RECORDS_PER_BURST) full_at_four++;
        if (int'(vif.awlen) + 1 < RECORDS_PER_BURST && burst_end != ring_end && burst_end % 4096 != 0) begin
          cz_tb_log::error($sformatf("write burst of %0d records at 0x%0h while %0d bursts were outstanding",
                                     int'(vif.awlen) + 1, vif.awaddr, open));
        end
      end
    end
  endfunction

  // Count read bursts as their valid rises, and check the first one after a
  // ring restart. A burst whose last beat is taken in this cycle has drained.
  function void watch_reads(longint unsigned cycle);
    int unsigned open;
    if (!vif.arvalid || ar_waiting) return;
    read_rises++;
    last_rise_cycle = cycle;
    if (!resume_watch) return;
    resume_watch = 0;
    resume_cycle = cycle;
    open = read_queue.size();
    resume_beats = read_beats;
    if (vif.rvalid && vif.rready) resume_beats++;
    if (vif.rvalid && vif.rready && vif.rlast && open > 0) open--;
    if (open != 0) begin
      cz_tb_log::error($sformatf("read burst at 0x%0h requested after the restart while %0d earlier bursts were still draining",
                                 vif.araddr, open));
    end
    if (vif.araddr != resume_address) begin
      cz_tb_log::error($sformatf("first read burst after the restart at 0x%0h, expected 0x%0h", vif.araddr,
                                 resume_address));
    end
  endfunction

  // A valid that is not taken must stay, with its payload unchanged
  function void check_stability();
    if (ar_waiting && (!vif.arvalid || vif.araddr != ar_address_seen || vif.arlen != ar_length_seen)) begin
      cz_tb_log::error("ARVALID or its payload changed before ARREADY");
    end
    if (aw_waiting && (!vif.awvalid || vif.awaddr != aw_address_seen)) begin
      cz_tb_log::error("AWVALID or its payload changed before AWREADY");
    end
    if (w_waiting && (!vif.wvalid || vif.wdata != w_data_seen)) begin
      cz_tb_log::error("WVALID or its payload changed before WREADY");
    end
    ar_waiting = vif.arvalid && !vif.arready;
    ar_address_seen = vif.araddr;
    ar_length_seen = vif.arlen;
    aw_waiting = vif.awvalid && !vif.awready;
    aw_address_seen = vif.awaddr;
    w_waiting = vif.wvalid && !vif.wready;
    w_data_seen = vif.wdata;
  endfunction
endclass
