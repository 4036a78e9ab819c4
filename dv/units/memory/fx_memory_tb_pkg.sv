`timescale 1ns / 1ps
// Models and drivers of the memory unit testbench
package fx_memory_tb_pkg;
  import fx_pkg::*;

  typedef bit [AxiDataWidth-1:0] beat_t;
  typedef bit [NodeBits-1:0] image_t;

  localparam longint unsigned PoolBase = 64'h0000_1000_0000;
  localparam longint unsigned DescBase = 64'h0000_2000_0000;
  localparam longint unsigned CplBase = 64'h0000_3000_0000;
  localparam longint unsigned RingSpan = 64'h1_0000;
  localparam longint unsigned FreeListBase = 64'h0000_4000_0000;
  localparam int unsigned LimboEntries = 64;
  localparam longint unsigned ScanBase = 64'h0000_5000_0000;
  localparam int unsigned ScanBeats = 4096;

  typedef class alloc_driver;

  // Shared error and mismatch count
  class tb_log;
    static int errors = 0;
    static longint unsigned cycle = 0;

    static function void fail(string text);
      errors++;
      $error("cycle %0d: %s", cycle, text);
    endfunction
  endclass

  function automatic int unsigned chance(int unsigned percent);
    return (($urandom % 100) < percent) ? 1 : 0;
  endfunction

  // One AXI burst as the subordinate sees it
  class axi_burst;
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned ready_cycle;
    beat_t data[$];
    bit [AxiStrbWidth-1:0] strb[$];
    bit error[$];
    bit any_error;
  endclass

  // AXI4 subordinate over a sparse memory
  class memory_model;
    virtual fx_memory_if vif;
    beat_t mem[longint unsigned];
    bit read_error_ids[int unsigned];
    bit write_error_ids[int unsigned];
    bit region_errors;
    int unsigned latency;
    int unsigned jitter;
    int unsigned ar_ready_pct;
    int unsigned aw_ready_pct;
    int unsigned w_ready_pct;
    int unsigned r_valid_pct;
    int unsigned b_valid_pct;
    axi_burst reads[$];
    axi_burst writes[$];
    axi_burst responses[$];
    axi_burst r_current;
    axi_burst b_current;
    longint unsigned r_beats;
    int unsigned node_write_errors;
    int unsigned cpl_write_errors;
    int unsigned node_writes;
    bit cpl_b_error[NumRings][$];
    longint unsigned cpl_b_addr[NumRings][$];
    bit scan_b_error[$];
    longint unsigned scan_b_addr[$];
    int unsigned scan_write_errors;
    int unsigned node_b_node[$];
    image_t node_b_image[$];
    int wb_pending[int unsigned];
    bit hold_spill_responses;
    int unsigned spills;
    int unsigned refills;

    function new(virtual fx_memory_if vif);
      this.vif = vif;
      latency = 60;
      jitter = 20;
      ar_ready_pct = 80;
      aw_ready_pct = 80;
      w_ready_pct = 80;
      r_valid_pct = 85;
      b_valid_pct = 80;
      region_errors = 1;
      r_beats = 0;
    endfunction

    static function beat_t initial_beat(longint unsigned index);
      beat_t value;
      for (int word = 0; word < 8; word++) begin
        value[word*32+:32] = 32'(index * 64'h9E37_79B1) ^ (32'(word) * 32'h85EB_CA6B) ^
            32'(index >> 32);
      end
      return value;
    endfunction

    function beat_t read_beat(longint unsigned addr);
      longint unsigned index = addr >> 5;
      if (mem.exists(index)) return mem[index];
      return initial_beat(index);
    endfunction

    function image_t read_node(int unsigned node);
      image_t image;
      for (int beat = 0; beat < BeatsPerNode; beat++) begin
        image[beat*AxiDataWidth+:AxiDataWidth] = read_beat(PoolBase + 512 * node + 32 * beat);
      end
      return image;
    endfunction

    // Error injection by address
    function bit read_error(longint unsigned addr);
      if (addr >= PoolBase && addr < DescBase) begin
        int unsigned node = int'((addr - PoolBase) >> 9);
        int unsigned beat = int'((addr >> 5) & 15);
        return read_error_ids.exists(node) && (beat == node % 16);
      end
      if (addr >= DescBase && addr < CplBase) return region_errors && ((addr >> 5) % 61 == 7);
      return 0;
    endfunction

    // Byte strobes applied to a beat
    static function beat_t merge(beat_t old, beat_t data, bit [AxiStrbWidth-1:0] strb);
      beat_t value = old;
      for (int byte_idx = 0; byte_idx < AxiStrbWidth; byte_idx++) begin
        if (strb[byte_idx]) value[byte_idx*8+:8] = data[byte_idx*8+:8];
      end
      return value;
    endfunction

    function bit write_error(longint unsigned addr);
      if (addr >= ScanBase) return region_errors && ((addr >> 5) % 37 == 11);
      if (addr >= FreeListBase) return 0;
      if (addr >= PoolBase && addr < DescBase) begin
        return write_error_ids.exists(int'((addr - PoolBase) >> 9));
      end
      if (addr >= CplBase) return region_errors && ((addr >> 5) % 53 == 5);
      return 0;
    endfunction

    // Free-list word at stack position
    function int unsigned free_list_word(longint unsigned position);
      beat_t beat = read_beat(FreeListBase + 4 * position);
      return beat[32*(position%8)+:32];
    endfunction

    // A burst overlapping a write that has not landed yet
    function bit unlanded_write(longint unsigned addr, int unsigned len);
      axi_burst pending[$];
      foreach (writes[index]) pending.push_back(writes[index]);
      foreach (responses[index]) begin
        if (responses[index] != b_current) pending.push_back(responses[index]);
      end
      foreach (pending[index]) begin
        if (pending[index].addr < addr + 32 * (len + 1) &&
            addr < pending[index].addr + 32 * (pending[index].len + 1)) begin
          return 1;
        end
      end
      return 0;
    endfunction

    function bit busy();
      return (reads.size() != 0) || (writes.size() != 0) || (responses.size() != 0);
    endfunction

    function void reset();
      reads.delete();
      writes.delete();
      responses.delete();
      r_current = null;
      b_current = null;
      for (int ring = 0; ring < NumRings; ring++) begin
        cpl_b_error[ring].delete();
        cpl_b_addr[ring].delete();
      end
      scan_b_error.delete();
      scan_b_addr.delete();
      node_b_node.delete();
      node_b_image.delete();
      wb_pending.delete();
      vif.m_axi_arready = 0;
      vif.m_axi_awready = 0;
      vif.m_axi_wready = 0;
      vif.m_axi_rvalid = 0;
      vif.m_axi_bvalid = 0;
    endfunction

    // Oldest burst of each ID that is due, picked at random
    function axi_burst pick(ref axi_burst list[$], input int skip_id = -1);
      axi_burst due[$];
      bit [63:0] seen = '0;
      foreach (list[index]) begin
        if (!seen[list[index].id] && list[index].id != skip_id) begin
          seen[list[index].id] = 1;
          if (list[index].ready_cycle <= tb_log::cycle) due.push_back(list[index]);
        end
      end
      if (due.size() == 0) return null;
      return due[$urandom % due.size()];
    endfunction

    function void remove(ref axi_burst list[$], input axi_burst burst);
      foreach (list[index]) begin
        if (list[index] == burst) begin
          list.delete(index);
          return;
        end
      end
    endfunction

    task automatic step();
      axi_burst burst;

      // Address channels
      if (vif.m_axi_arvalid && vif.m_axi_arready) begin
        burst = new();
        burst.id = vif.m_axi_arid;
        burst.addr = vif.m_axi_araddr;
        burst.len = vif.m_axi_arlen;
        burst.beat = 0;
        burst.ready_cycle = tb_log::cycle + latency + ((jitter != 0) ? $urandom % jitter : 0);
        if (vif.m_axi_arsize != 3'd5 || vif.m_axi_arburst != AxiBurstIncr ||
            vif.m_axi_arcache != 4'b0011 || vif.m_axi_arprot != 3'd0) begin
          tb_log::fail("AR attributes wrong");
        end
        // Read data is taken here, so a refill ahead of its spill's landing reads stale ids
        if (burst.id == AxiIdFreeList) begin
          refills++;
          if (unlanded_write(burst.addr, burst.len)) begin
            tb_log::fail($sformatf("refill of %h issued before the spill of those lines landed",
                                   burst.addr));
          end
        end
        for (int beat = 0; beat <= burst.len; beat++) begin
          burst.data.push_back(read_beat(burst.addr + 32 * beat));
          burst.error.push_back(read_error(burst.addr + 32 * beat));
        end
        reads.push_back(burst);
      end
      if (vif.m_axi_awvalid && vif.m_axi_awready) begin
        burst = new();
        burst.id = vif.m_axi_awid;
        burst.addr = vif.m_axi_awaddr;
        burst.len = vif.m_axi_awlen;
        burst.beat = 0;
        burst.any_error = 0;
        spills += (burst.id == AxiIdFreeList);
        if (vif.m_axi_awsize != 3'd5 || vif.m_axi_awburst != AxiBurstIncr ||
            vif.m_axi_awcache != 4'b0011 || vif.m_axi_awprot != 3'd0) begin
          tb_log::fail("AW attributes wrong");
        end
        writes.push_back(burst);
      end

      // Write data lands at once, the response follows later
      if (vif.m_axi_wvalid && vif.m_axi_wready) begin
        if (writes.size() == 0) begin
          tb_log::fail("W beat without AW");
        end else begin
          burst = writes[0];
          if (vif.m_axi_wstrb != '1 && burst.id != AxiIdScanOut) begin
            tb_log::fail("partial write strobe");
          end
          if (vif.m_axi_wlast != (burst.beat == burst.len)) begin
            tb_log::fail($sformatf("WLAST %0d on beat %0d of len %0d", vif.m_axi_wlast,
                                   burst.beat, burst.len));
          end
          burst.data.push_back(vif.m_axi_wdata);
          burst.strb.push_back(vif.m_axi_wstrb);
          burst.any_error |= write_error(burst.addr + 32 * burst.beat);
          burst.beat++;
          if (burst.beat > burst.len) begin
            void'(writes.pop_front());
            burst.ready_cycle = tb_log::cycle + 5 + $urandom % 30;
            responses.push_back(burst);
          end
        end
      end

      // Read data, interleaved across IDs
      if (vif.m_axi_rvalid && vif.m_axi_rready) begin
        r_beats++;
        r_current.beat++;
        if (r_current.beat > r_current.len) remove(reads, r_current);
        r_current = null;
      end
      if (r_current == null) begin
        burst = chance(r_valid_pct) ? pick(reads) : null;
        if (burst != null) begin
          r_current = burst;
          vif.m_axi_rvalid <= 1;
          vif.m_axi_rid <= AxiIdWidth'(burst.id);
          vif.m_axi_rdata <= burst.data[burst.beat];
          vif.m_axi_rresp <= burst.error[burst.beat] ? AxiRespSlvErr : AxiRespOkay;
          vif.m_axi_rlast <= (burst.beat == burst.len);
        end else begin
          vif.m_axi_rvalid <= 0;
          vif.m_axi_rdata <= 'x;
        end
      end

      // Write responses
      if (vif.m_axi_bvalid && vif.m_axi_bready) begin
        if (b_current.id >= AxiIdCplBase && b_current.id < AxiIdCplBase + NumRings) begin
          cpl_b_error[b_current.id-AxiIdCplBase].push_back(b_current.any_error);
          cpl_b_addr[b_current.id-AxiIdCplBase].push_back(b_current.addr);
          if (b_current.any_error) cpl_write_errors++;
        end else if (b_current.id == AxiIdScanOut) begin
          scan_b_error.push_back(b_current.any_error);
          scan_b_addr.push_back(b_current.addr);
          if (b_current.any_error) scan_write_errors++;
        end else if (b_current.id >= AxiIdNodeWriteBase) begin
          int unsigned node = int'((b_current.addr - PoolBase) >> 9);
          image_t image;
          foreach (b_current.data[beat]) image[beat*AxiDataWidth+:AxiDataWidth] = b_current.data[beat];
          node_b_node.push_back(node);
          node_b_image.push_back(image);
          node_writes++;
          if (b_current.any_error) node_write_errors++;
          if (wb_pending.exists(node)) begin
            wb_pending[node]--;
            if (wb_pending[node] == 0) wb_pending.delete(node);
          end
        end
        remove(responses, b_current);
        b_current = null;
      end
      if (b_current == null) begin
        burst = chance(b_valid_pct) ?
            pick(responses, hold_spill_responses ? int'(AxiIdFreeList) : -1) : null;
        if (burst != null) begin
          // Data lands when the response is chosen, so writes on different IDs land in any order
          foreach (burst.data[beat]) begin
            mem[(burst.addr>>5)+beat] = merge(read_beat(burst.addr + 32 * beat), burst.data[beat],
                                              burst.strb[beat]);
          end
          b_current = burst;
          vif.m_axi_bvalid <= 1;
          vif.m_axi_bid <= AxiIdWidth'(burst.id);
          vif.m_axi_bresp <= burst.any_error ? AxiRespSlvErr : AxiRespOkay;
        end else begin
          vif.m_axi_bvalid <= 0;
        end
      end

      vif.m_axi_arready <= chance(ar_ready_pct);
      vif.m_axi_awready <= chance(aw_ready_pct);
      vif.m_axi_wready <= chance(w_ready_pct);
    endtask
  endclass

  // Node cache side: misses, fills and write-backs against a reference image per node
  class cache_driver;
    virtual fx_memory_if vif;
    memory_model memory;
    image_t reference[int unsigned];
    bit slot_busy[NumMshrs];
    int unsigned slot_node[NumMshrs];
    image_t slot_image[NumMshrs];
    bit slot_error[NumMshrs];
    int unsigned slot_bank[NumMshrs];
    bit slot_read[NumMshrs];
    int unsigned node_misses[int unsigned];
    int unsigned node_range;
    int unsigned miss_pct;
    int unsigned wb_pct;
    int unsigned fill_ready_pct;
    bit enable;
    int unsigned misses;
    int unsigned fills_done;
    int unsigned forwarded;
    int unsigned error_fills;
    int unsigned writebacks;
    int unsigned dead_writebacks;
    int unsigned wb_limbo_pct;
    alloc_driver pool;

    // Node writes of set operations on their own port
    int unsigned scan_wb_pct;
    int unsigned scan_writes;
    int unsigned scan_forwarded;
    int unsigned scan_idle_checks;
    int scan_next_id;
    bit from_scan[int unsigned];
    bit slot_scan[NumMshrs];

    // Every accepted node write per id in order, and scan writes until their idle window ends
    image_t write_images[int unsigned][$];
    bit write_scan[int unsigned][$];
    longint unsigned steps;
    longint unsigned scan_open_start[$];
    longint scan_open_end[$];
    int unsigned scan_open_node[$];
    longint scan_open_answer[$];
    longint scan_open_inval[$];

    // Ids of set-engine writes whose cache invalidation has not been accepted
    int unsigned scan_stale[int unsigned];
    int unsigned scan_invals;
    int unsigned stale_drops;
    bit wb_stale_seen;

    function new(virtual fx_memory_if vif, memory_model memory);
      this.vif = vif;
      this.memory = memory;
      wb_limbo_pct = 30;
      node_range = 48;
      miss_pct = 40;
      wb_pct = 15;
      fill_ready_pct = 80;
      scan_wb_pct = 0;
      scan_next_id = -1;
      enable = 1;
    endfunction

    function bit scan_busy();
      return scan_open_start.size() != 0 || vif.scan_mem_node_valid;
    endfunction

    function image_t image_of(int unsigned node);
      if (reference.exists(node)) return reference[node];
      return memory.read_node(node);
    endfunction

    function int unsigned busy_slots();
      int unsigned count = 0;
      foreach (slot_busy[slot]) count += slot_busy[slot];
      return count;
    endfunction

    function void reset();
      foreach (slot_busy[slot]) slot_busy[slot] = 0;
      node_misses.delete();
      // Write-backs that had not reached memory are lost with the reset
      foreach (reference[node]) reference[node] = memory.read_node(node);
      write_images.delete();
      write_scan.delete();
      scan_open_start.delete();
      scan_open_end.delete();
      scan_open_node.delete();
      scan_open_answer.delete();
      scan_open_inval.delete();
      scan_stale.delete();
      wb_stale_seen = 0;
      from_scan.delete();
      scan_next_id = -1;
      vif.cache_mem_miss_valid = 0;
      vif.cache_mem_wb_valid = 0;
      vif.scan_mem_node_valid = 0;
      vif.cache_mem_fill_ready = 0;
    endfunction

    function void saw_read(int unsigned slot);
      slot_read[slot] = 1;
    endfunction

    // A scan write is open from the cycle after its handshake to the cycle after
    // both its response and the invalidation of its id
    function bit scan_open_now();
      foreach (scan_open_start[index]) begin
        if (scan_open_start[index] < steps &&
            (scan_open_end[index] < 0 || scan_open_end[index] >= longint'(steps) - 1)) begin
          return 1;
        end
      end
      return 0;
    endfunction

    function void accept_write(int unsigned node, image_t image, bit scan);
      reference[node] = image;
      write_images[node].push_back(image);
      write_scan[node].push_back(scan);
      if (memory.wb_pending.exists(node)) memory.wb_pending[node]++;
      else memory.wb_pending[node] = 1;
    endfunction

    function void scan_close(int unsigned index);
      if (scan_open_answer[index] >= 0 && scan_open_inval[index] >= 0) begin
        scan_open_end[index] = (scan_open_answer[index] > scan_open_inval[index]) ?
            scan_open_answer[index] : scan_open_inval[index];
      end
    endfunction

    // Accepted invalidation of an id that a set-engine write left stale
    function void scan_invalidated(int unsigned node);
      if (scan_stale[node] == 1) scan_stale.delete(node);
      else scan_stale[node]--;
      foreach (scan_open_node[index]) begin
        if (scan_open_node[index] == node && scan_open_inval[index] < 0) begin
          // The allocation driver steps after this one has counted the cycle,
          // and idle may rise in the cycle after the handshake, one cycle
          // sooner than after a write response
          scan_open_inval[index] = longint'(steps) - 2;
          scan_close(index);
          break;
        end
      end
      scan_invals++;
    endfunction

    // Node writes land in acceptance order per id
    function void node_responses();
      while (memory.node_b_node.size() != 0) begin
        int unsigned node = memory.node_b_node.pop_front();
        image_t image = memory.node_b_image.pop_front();
        if (!write_images.exists(node) || write_images[node].size() == 0) begin
          tb_log::fail($sformatf("node write of %0d that was never accepted", node));
        end else begin
          image_t oldest = write_images[node].pop_front();
          bit scan = write_scan[node].pop_front();
          if (image != oldest) begin
            tb_log::fail($sformatf("node write of %0d out of order or with wrong data", node));
          end
          if (scan) begin
            bit found = 0;
            foreach (scan_open_node[index]) begin
              if (scan_open_node[index] == node && scan_open_answer[index] < 0) begin
                scan_open_answer[index] = longint'(steps);
                scan_close(index);
                found = 1;
                break;
              end
            end
            if (!found) tb_log::fail($sformatf("scan write of %0d answered twice", node));
          end
          if (write_images[node].size() == 0) begin
            write_images.delete(node);
            write_scan.delete(node);
          end
        end
      end
    endfunction

    task automatic step();
      fx_fill_t fill;
      fx_miss_t miss;
      int unsigned node;
      int unsigned slot;
      int unsigned drops_before;

      // Idle of the scan node port against the open scan writes
      if (vif.mem_scan_node_idle != !scan_open_now()) begin
        tb_log::fail($sformatf("scan node idle %0d with %0d scan writes tracked",
                               vif.mem_scan_node_idle, scan_open_start.size()));
      end
      scan_idle_checks++;
      for (int index = scan_open_start.size() - 1; index >= 0; index--) begin
        if (scan_open_end[index] >= 0 && scan_open_end[index] < longint'(steps) - 1) begin
          scan_open_start.delete(index);
          scan_open_end.delete(index);
          scan_open_node.delete(index);
          scan_open_answer.delete(index);
          scan_open_inval.delete(index);
        end
      end
      node_responses();

      // Accepted miss
      if (vif.cache_mem_miss_valid && vif.mem_cache_miss_ready) begin
        slot = vif.cache_mem_miss.mshr;
        node = vif.cache_mem_miss.id;
        slot_image[slot] = image_of(node);
        slot_error[slot] = 0;
        for (int beat = 0; beat < BeatsPerNode; beat++) begin
          slot_error[slot] |= memory.read_error(PoolBase + 512 * node + 32 * beat);
        end
        slot_bank[slot] = 0;
        slot_read[slot] = 0;
        slot_scan[slot] = from_scan.exists(node);
        misses++;
        vif.cache_mem_miss_valid <= 0;
      end

      // Accepted write-back. One that waited on the port in any cycle in which
      // its id was left stale by a set-engine write is dead and must not
      // reach memory.
      drops_before = stale_drops;
      if (vif.cache_mem_wb_valid && scan_stale.exists(vif.cache_mem_wb.id)) wb_stale_seen = 1;
      if (vif.cache_mem_wb_valid && vif.mem_cache_wb_ready) begin
        if (wb_stale_seen) begin
          stale_drops++;
        end else begin
          accept_write(vif.cache_mem_wb.id, vif.cache_mem_wb.node, 0);
          from_scan.delete(vif.cache_mem_wb.id);
        end
        wb_stale_seen = 0;
        writebacks++;
        vif.cache_mem_wb_valid <= 0;
      end

      // Accepted node of a set operation
      if (vif.scan_mem_node_valid && vif.mem_scan_node_ready) begin
        if (vif.cache_mem_wb_valid && vif.mem_cache_wb_ready && stale_drops == drops_before) begin
          tb_log::fail("write-back and scan node taken in one cycle");
        end
        accept_write(vif.scan_mem_node.id, vif.scan_mem_node.node, 1);
        from_scan[vif.scan_mem_node.id] = 1;
        scan_open_start.push_back(steps);
        scan_open_end.push_back(-1);
        scan_open_node.push_back(vif.scan_mem_node.id);
        scan_open_answer.push_back(-1);
        scan_open_inval.push_back(-1);
        if (scan_stale.exists(vif.scan_mem_node.id)) scan_stale[vif.scan_mem_node.id]++;
        else scan_stale[vif.scan_mem_node.id] = 1;
        scan_writes++;
        scan_next_id = -1;
        vif.scan_mem_node_valid <= 0;
      end

      // Fill words against the image taken at the miss
      if (vif.mem_cache_fill_valid && vif.cache_mem_fill_ready) begin
        fill = vif.mem_cache_fill;
        slot = fill.mshr;
        if (!slot_busy[slot]) begin
          tb_log::fail($sformatf("fill for idle slot %0d", slot));
        end else begin
          if (fill.bank != slot_bank[slot] || fill.last != (slot_bank[slot] == 7)) begin
            tb_log::fail($sformatf("slot %0d fill bank %0d last %0d, expected bank %0d", slot,
                                   fill.bank, fill.last, slot_bank[slot]));
          end
          if (fill.data != slot_image[slot][slot_bank[slot]*BankBits+:BankBits]) begin
            tb_log::fail($sformatf("slot %0d node %0d bank %0d data mismatch", slot,
                                   slot_node[slot], slot_bank[slot]));
          end
          if (fill.last) begin
            if (fill.error != slot_error[slot]) begin
              tb_log::fail($sformatf("slot %0d node %0d fill error %0d, expected %0d", slot,
                                     slot_node[slot], fill.error, slot_error[slot]));
            end
            error_fills += fill.error;
            if (!slot_read[slot]) forwarded++;
            if (!slot_read[slot] && slot_scan[slot]) scan_forwarded++;
            slot_busy[slot] = 0;
            node_misses.delete(slot_node[slot]);
            fills_done++;
          end
          slot_bank[slot]++;
        end
      end

      // New miss on an idle slot, never a node already missing or on its way back
      if (enable && !vif.cache_mem_miss_valid && chance(miss_pct)) begin
        node = $urandom % node_range;
        slot = $urandom % NumMshrs;
        for (int step = 0; step < NumMshrs && slot_busy[slot]; step++) begin
          slot = (slot + 1) % NumMshrs;
        end
        if (!slot_busy[slot] && !node_misses.exists(node) &&
            !(vif.cache_mem_wb_valid && vif.cache_mem_wb.id == node) &&
            !(vif.scan_mem_node_valid && vif.scan_mem_node.id == node)) begin
          miss.mshr = MshrIdxWidth'(slot);
          miss.id = node;
          slot_busy[slot] = 1;
          slot_node[slot] = node;
          node_misses[node] = 1;
          vif.cache_mem_miss_valid <= 1;
          vif.cache_mem_miss <= miss;
        end
      end

      // New write-back of a node that is not being read, sometimes the dead image of a freed
      // node. A line is gone once invalidated, so no write-back follows for a free id.
      if (enable && !vif.cache_mem_wb_valid && wb_pct != 0 && chance(wb_pct)) begin
        fx_writeback_t wb;
        int dead = (pool != null && chance(wb_limbo_pct)) ? pool.dirty_limbo_id() : -1;
        node = (dead >= 0) ? dead : $urandom % node_range;
        if (!node_misses.exists(node) && !memory.read_error_ids.exists(node) &&
            (pool == null || pool.wb_allowed(node))) begin
          dead_writebacks += (dead >= 0);
          wb.id = node;
          for (int word = 0; word < NodeBits / 32; word++) wb.node[word*32+:32] = $urandom;
          vif.cache_mem_wb_valid <= 1;
          vif.cache_mem_wb <= wb;
        end
      end

      // New node of a set operation, never an id that is free or about to be freed
      if (enable && !vif.scan_mem_node_valid && scan_wb_pct != 0 && chance(scan_wb_pct)) begin
        fx_writeback_t wb;
        node = $urandom % node_range;
        if (!node_misses.exists(node) && !memory.read_error_ids.exists(node) &&
            !(vif.cache_mem_miss_valid && vif.cache_mem_miss.id == node) &&
            (pool == null || pool.scan_write_allowed(node))) begin
          wb.id = node;
          for (int word = 0; word < NodeBits / 32; word++) wb.node[word*32+:32] = $urandom;
          scan_next_id = int'(node);
          vif.scan_mem_node_valid <= 1;
          vif.scan_mem_node <= wb;
        end
      end

      vif.cache_mem_fill_ready <= chance(fill_ready_pct);
      steps++;
    endtask
  endclass

  // Front end side: descriptor fetches and completion writes
  class fe_driver;
    virtual fx_memory_if vif;
    memory_model memory;
    longint unsigned fetch_addr[NumRings][$];
    bit fetch_last[NumRings][$];
    longint unsigned cpl_addr[NumRings][$];
    beat_t cpl_data[NumRings][$];
    int unsigned cpl_slot[NumRings];
    int unsigned fetch_pct;
    int unsigned cpl_pct;
    bit enable;
    int unsigned fetch_beats;
    int unsigned fetch_errors;
    int unsigned cpl_done;
    int unsigned cpl_errors;

    function new(virtual fx_memory_if vif, memory_model memory);
      this.vif = vif;
      this.memory = memory;
      fetch_pct = 10;
      cpl_pct = 15;
      enable = 1;
    endfunction

    // The front end holds at most 32 descriptors, so at most 32 fetches and completions are open
    function int unsigned open_fetches();
      int unsigned count = 0;
      for (int ring = 0; ring < NumRings; ring++) begin
        foreach (fetch_last[ring][index]) count += fetch_last[ring][index];
      end
      return count;
    endfunction

    function int unsigned open_completions();
      int unsigned count = 0;
      for (int ring = 0; ring < NumRings; ring++) count += cpl_addr[ring].size();
      return count;
    endfunction

    function bit busy();
      for (int ring = 0; ring < NumRings; ring++) begin
        if (fetch_addr[ring].size() != 0 || cpl_addr[ring].size() != 0) return 1;
      end
      return 0;
    endfunction

    function void reset();
      for (int ring = 0; ring < NumRings; ring++) begin
        fetch_addr[ring].delete();
        fetch_last[ring].delete();
        cpl_addr[ring].delete();
        cpl_data[ring].delete();
      end
      vif.fe_mem_fetch_valid = 0;
      vif.fe_mem_cpl_valid = 0;
    endfunction

    task automatic step();
      fx_fetch_req_t fetch;
      fx_fetch_beat_t beat;
      fx_cpl_write_t cpl;
      int unsigned ring;

      // Accepted fetch, one expected beat per address
      if (vif.fe_mem_fetch_valid && vif.mem_fe_fetch_ready) begin
        fetch = vif.fe_mem_fetch;
        for (int index = 0; index <= fetch.len; index++) begin
          fetch_addr[fetch.ring].push_back(fetch.addr + 32 * index);
          fetch_last[fetch.ring].push_back(index == fetch.len);
        end
        vif.fe_mem_fetch_valid <= 0;
      end

      // Fetch beats in order within a ring
      if (vif.mem_fe_fetch_beat_valid) begin
        beat = vif.mem_fe_fetch_beat;
        if (fetch_addr[beat.ring].size() == 0) begin
          tb_log::fail($sformatf("unexpected fetch beat on ring %0d", beat.ring));
        end else begin
          longint unsigned addr = fetch_addr[beat.ring].pop_front();
          bit last = fetch_last[beat.ring].pop_front();
          if (beat.data != memory.read_beat(addr) || beat.last != last ||
              beat.error != memory.read_error(addr)) begin
            tb_log::fail($sformatf("ring %0d fetch beat at %h wrong", beat.ring, addr));
          end
          fetch_errors += beat.error;
          fetch_beats++;
        end
      end

      // Accepted completion entry
      if (vif.fe_mem_cpl_valid && vif.mem_fe_cpl_ready) begin
        cpl = vif.fe_mem_cpl;
        cpl_addr[cpl.ring].push_back(cpl.addr);
        cpl_data[cpl.ring].push_back(cpl.data);
        vif.fe_mem_cpl_valid <= 0;
      end

      // Completion responses in ring order, the entry already in memory
      if (vif.mem_fe_cpl_done_valid) begin
        ring = vif.mem_fe_cpl_done.ring;
        if (cpl_addr[ring].size() == 0 || memory.cpl_b_addr[ring].size() == 0) begin
          tb_log::fail($sformatf("unexpected completion done on ring %0d", ring));
        end else begin
          longint unsigned addr = cpl_addr[ring].pop_front();
          beat_t data = cpl_data[ring].pop_front();
          longint unsigned b_addr = memory.cpl_b_addr[ring].pop_front();
          bit b_error = memory.cpl_b_error[ring].pop_front();
          if (b_addr != addr) begin
            tb_log::fail($sformatf("ring %0d done for %h, expected %h", ring, b_addr, addr));
          end
          if (memory.read_beat(addr) != data) begin
            tb_log::fail($sformatf("ring %0d completion at %h not in memory", ring, addr));
          end
          if (vif.mem_fe_cpl_done.error != b_error) begin
            tb_log::fail($sformatf("ring %0d completion error flag wrong", ring));
          end
          cpl_errors += vif.mem_fe_cpl_done.error;
          cpl_done++;
        end
      end

      // New fetch inside one 4 KiB page
      if (enable && !vif.fe_mem_fetch_valid && chance(fetch_pct) &&
          open_fetches() < DescPoolEntries - 1) begin
        longint unsigned offset;
        int unsigned room;
        fetch.ring = RingIdWidth'($urandom % NumRings);
        offset = 32 * ($urandom % (RingSpan / 32));
        room = int'((4096 - (offset % 4096)) / 32);
        if (room < 2) offset -= 32;
        room = int'((4096 - (offset % 4096)) / 32);
        fetch.addr = AxiAddrWidth'(DescBase + fetch.ring * RingSpan + offset);
        fetch.len = AxiLenWidth'(1 + $urandom % 31);
        if (fetch.len > room - 1) fetch.len = AxiLenWidth'(room - 1);
        vif.fe_mem_fetch_valid <= 1;
        vif.fe_mem_fetch <= fetch;
      end

      // New completion entry at the ring's next slot
      if (enable && !vif.fe_mem_cpl_valid && chance(cpl_pct) &&
          open_completions() < DescPoolEntries - 1) begin
        ring = $urandom % NumRings;
        cpl.ring = RingIdWidth'(ring);
        cpl.addr = AxiAddrWidth'(CplBase + ring * RingSpan + 32 * (cpl_slot[ring] % 256));
        for (int word = 0; word < 8; word++) cpl.data[word*32+:32] = $urandom;
        cpl_slot[ring]++;
        vif.fe_mem_cpl_valid <= 1;
        vif.fe_mem_cpl <= cpl;
      end
    endtask
  endclass

  // Scan output beats, each checked in memory and against its error flag when its done arrives
  class scan_out_driver;
    virtual fx_memory_if vif;
    memory_model memory;
    longint unsigned done_addr[$];
    beat_t done_image[$];
    bit done_error[$];
    int unsigned next_index;
    int unsigned out_pct;
    bit enable;
    int unsigned beats;
    int unsigned partial_beats;
    int unsigned lost;
    int unsigned done;
    int unsigned errors;

    function new(virtual fx_memory_if vif, memory_model memory);
      this.vif = vif;
      this.memory = memory;
      out_pct = 20;
      enable = 1;
    endfunction

    function bit busy();
      return (done_addr.size() != 0) || vif.scan_mem_out_valid;
    endfunction

    // Beats without a response are dropped with the reset
    function void reset();
      lost += done_addr.size();
      done_addr.delete();
      done_image.delete();
      done_error.delete();
      vif.scan_mem_out_valid = 0;
    endfunction

    task automatic step();
      fx_scan_write_t out;

      // Accepted beat, its expected image taken before it lands
      if (vif.scan_mem_out_valid && vif.mem_scan_out_ready) begin
        out = vif.scan_mem_out;
        done_addr.push_back(out.addr);
        done_image.push_back(memory_model::merge(memory.read_beat(out.addr), out.data, out.strb));
        done_error.push_back(memory.write_error(out.addr));
        beats++;
        partial_beats += (out.strb != '1);
        vif.scan_mem_out_valid <= 0;
      end

      // Responses in order, the beat already in memory
      if (vif.mem_scan_out_done_valid) begin
        if (done_addr.size() == 0 || memory.scan_b_addr.size() == 0) begin
          tb_log::fail("unexpected scan output done");
        end else begin
          longint unsigned addr = done_addr.pop_front();
          beat_t image = done_image.pop_front();
          bit error = done_error.pop_front();
          longint unsigned b_addr = memory.scan_b_addr.pop_front();
          void'(memory.scan_b_error.pop_front());
          if (b_addr != addr) begin
            tb_log::fail($sformatf("scan done for %h, expected %h", b_addr, addr));
          end
          if (memory.read_beat(addr) != image) begin
            tb_log::fail($sformatf("scan beat at %h wrong in memory", addr));
          end
          if (vif.mem_scan_out_done_error != error) begin
            tb_log::fail($sformatf("scan done at %h error %0d, expected %0d", addr,
                                   vif.mem_scan_out_done_error, error));
          end
          errors += vif.mem_scan_out_done_error;
          done++;
        end
      end

      // New beat, mostly in sequence, with random strobes
      if (enable && !vif.scan_mem_out_valid && chance(out_pct)) begin
        next_index = (next_index + 1 + ((chance(10) != 0) ? $urandom % 8 : 0)) % ScanBeats;
        out.addr = AxiAddrWidth'(ScanBase + 32 * next_index);
        for (int word = 0; word < 8; word++) out.data[word*32+:32] = $urandom;
        case ($urandom % 4)
          0: out.strb = '1;
          1: out.strb = '0;
          default: out.strb = AxiStrbWidth'($urandom);
        endcase
        vif.scan_mem_out_valid <= 1;
        vif.scan_mem_out <= out;
      end
    endtask
  endclass

  // Allocator, limbo and free stack requests against a model of the pool. Every id below the
  // bump pointer is exactly one of held (allocated), in limbo or on the stack.
  class alloc_driver;
    virtual fx_memory_if vif;
    memory_model memory;
    longint pool_size;
    longint bump;
    longint reserved;
    longint limbo_reserved;
    longint scan_reserved;
    bit enable;
    int unsigned quiet;
    cache_driver writer;

    // Requests of the directed two-engine sequence, driven on the next step
    longint upd_reserve_request;
    longint scan_reserve_request;
    longint upd_unreserve_request;
    longint scan_unreserve_request;
    bit both_alloc_request;

    // Answers on their way, decided in the last cycle. An answer is expected when the model
    // knew the decision, and otherwise, while a recount settles, the unit's answer is taken.
    bit upd_answer_open;
    bit upd_answer_known;
    bit upd_answer_expect;
    longint upd_answer_count;
    bit scan_answer_open;
    bit scan_answer_known;
    bit scan_answer_expect;
    longint scan_answer_count;
    bit limbo_answer_open;
    bit limbo_answer_expect;

    // Dispatcher's free count of the next cycle, from the available count of this one
    bit free_known;
    longint free_expect;
    bit quiet_known;
    bit quiet_expect;
    int unsigned free_saturated_cycles;
    int unsigned free_exact_cycles;
    int unsigned free_at_edge;
    int unsigned free_below_edge;

    // Traffic mix
    int unsigned reserve_pct;
    int unsigned unreserve_pct;
    int unsigned alloc_pct;
    int unsigned free_pct;
    int unsigned limbo_reserve_pct;
    int unsigned inval_ready_pct;
    int unsigned pass_rise_pct;
    int unsigned pass_fall_pct;
    int unsigned low_id_pct;
    int unsigned low_id_range;
    bit passes;

    // Register writes and flush start, driven on the next step
    longint bump_request;
    longint depth_request;
    bit flush_request;

    // Pool model
    bit held[int unsigned];
    int unsigned held_list[$];
    bit [NumContexts-1:0] limbo_mask[int unsigned];
    bit limbo_clean[int unsigned];
    int unsigned stack[$];
    bit stacked[int unsigned];

    // Event counts
    int unsigned reserves_ok;
    int unsigned reserves_refused;
    int unsigned allocs;
    int unsigned stack_allocs;
    int unsigned frees;
    int unsigned releases;
    int unsigned invals;
    int unsigned limbo_reserves_ok;
    int unsigned limbo_reserves_refused;
    int unsigned dead_invals;
    int unsigned exhausted_cycles;
    int unsigned limbo_full_cycles;
    int unsigned scan_reserves_ok;
    int unsigned scan_reserves_refused;
    int unsigned scan_refused_for_update;
    int unsigned both_reserves_ok;
    int unsigned scan_allocs;
    int unsigned both_alloc_cycles;
    int unsigned quiet_cycles;
    int unsigned quiet_checks;

    function new(virtual fx_memory_if vif, memory_model memory);
      this.vif = vif;
      this.memory = memory;
      reserve_pct = 30;
      unreserve_pct = 15;
      alloc_pct = 40;
      free_pct = 0;
      limbo_reserve_pct = 0;
      inval_ready_pct = 60;
      pass_rise_pct = 2;
      pass_fall_pct = 5;
      low_id_pct = 30;
      low_id_range = 48;
      passes = 1;
      bump_request = -1;
      depth_request = -1;
      upd_reserve_request = -1;
      scan_reserve_request = -1;
      upd_unreserve_request = -1;
      scan_unreserve_request = -1;
    endfunction

    function longint available();
      longint value = pool_size - bump + stack.size() - reserved - scan_reserved;
      return (value < 0) ? 0 : value;
    endfunction

    // Largest free count the dispatcher's port carries
    function longint free_max();
      return (longint'(1) << PoolFreeWidth) - 1;
    endfunction

    function longint limbo_room();
      return LimboEntries - limbo_mask.size() - limbo_reserved;
    endfunction

    // Counters go with the reset, and so do limbo and the on-chip stack
    function void reset();
      bump = 0;
      reserved = 0;
      scan_reserved = 0;
      limbo_reserved = 0;
      quiet = 3;
      upd_reserve_request = -1;
      scan_reserve_request = -1;
      upd_unreserve_request = -1;
      scan_unreserve_request = -1;
      both_alloc_request = 0;
      upd_answer_open = 0;
      scan_answer_open = 0;
      limbo_answer_open = 0;
      free_known = 0;
      quiet_known = 0;
      bump_request = -1;
      depth_request = -1;
      flush_request = 0;
      held.delete();
      held_list.delete();
      limbo_mask.delete();
      limbo_clean.delete();
      stack.delete();
      stacked.delete();
      vif.upd_mem_reserve_valid = 0;
      vif.upd_mem_unreserve_valid = 0;
      vif.upd_mem_alloc_valid = 0;
      vif.scan_mem_reserve_valid = 0;
      vif.scan_mem_unreserve_valid = 0;
      vif.scan_mem_alloc_valid = 0;
      vif.fe_mem_bump_write_valid = 0;
      vif.fe_mem_stack_write_valid = 0;
      vif.fe_mem_flush_start = 0;
      vif.upd_mem_free_valid = 0;
      vif.upd_mem_limbo_reserve_valid = 0;
      vif.upd_mem_limbo_unreserve_valid = 0;
      vif.cache_mem_inval_ready = 0;
      vif.search_mem_pass_active = '0;
    endfunction

    // Ids below a written bump pointer that are not free belong to trees
    function void bump_written(longint value);
      bump = value;
      held.delete();
      held_list.delete();
      for (int unsigned id = 0; id < value && id < pool_size; id++) begin
        if (!limbo_mask.exists(id) && !stacked.exists(id)) begin
          held[id] = 1;
          held_list.push_back(id);
        end
      end
    endfunction

    function void take_held(int unsigned id);
      held.delete(id);
      foreach (held_list[index]) begin
        if (held_list[index] == id) begin
          held_list.delete(index);
          break;
        end
      end
    endfunction

    // The cache may write back a dead node until its line is invalidated
    function bit wb_allowed(int unsigned id);
      if (stacked.exists(id)) return 0;
      if (limbo_clean.exists(id) && limbo_clean[id]) return 0;
      return 1;
    endfunction

    function int dirty_limbo_id();
      int unsigned ids[$];
      foreach (limbo_clean[id]) if (!limbo_clean[id]) ids.push_back(id);
      if (ids.size() == 0) return -1;
      return int'(ids[$urandom%ids.size()]);
    endfunction

    function bit wb_pending(int unsigned id);
      return memory.wb_pending.exists(id) ||
          (vif.cache_mem_wb_valid && vif.cache_mem_wb.id == id) ||
          (vif.scan_mem_node_valid && vif.scan_mem_node.id == id);
    endfunction

    // The scan engine writes only nodes it holds, so never a free id or one being freed
    function bit scan_write_allowed(int unsigned id);
      return !limbo_mask.exists(id) && !stacked.exists(id) &&
          !(vif.upd_mem_free_valid && vif.upd_mem_free_id == id);
    endfunction

    // Allocation, never-used ids first and then the top of the stack
    function void take_alloc(int unsigned id);
      bit from_stack = (bump >= pool_size);
      if (bump < pool_size) begin
        if (id != 32'(bump)) tb_log::fail($sformatf("alloc id %0d, expected %0d", id, bump));
        bump++;
      end else if (stack.size() == 0) begin
        tb_log::fail($sformatf("alloc id %0d from an empty stack", id));
      end else begin
        if (id != stack[$]) begin
          tb_log::fail($sformatf("alloc id %0d, expected %0d from the stack", id, stack[$]));
        end
        stacked.delete(stack[$]);
        void'(stack.pop_back());
        stack_allocs++;
      end
      if (held.exists(id) || limbo_mask.exists(id) || stacked.exists(id)) begin
        tb_log::fail($sformatf("alloc id %0d is not free", id));
      end
      if (from_stack && wb_pending(id)) begin
        tb_log::fail($sformatf("alloc id %0d with a write-back pending", id));
      end
      held[id] = 1;
      held_list.push_back(id);
      allocs++;
    endfunction

    function int unsigned pick_free();
      if (chance(low_id_pct)) begin
        int unsigned low[$];
        foreach (held_list[index]) begin
          if (held_list[index] < low_id_range) low.push_back(held_list[index]);
        end
        if (low.size() != 0) return low[$urandom%low.size()];
      end
      return held_list[$urandom%held_list.size()];
    endfunction

    // Pool balance: never used, held, limbo and stacked ids add up to the pool
    function void check_balance(string phase);
      longint never_used = (pool_size > bump) ? pool_size - bump : 0;
      int unsigned places;
      if (held.size() + limbo_mask.size() + stack.size() + never_used != pool_size) begin
        tb_log::fail($sformatf(
                     "%s: pool does not balance: %0d held, %0d limbo, %0d stacked, %0d never used, pool %0d",
                     phase, held.size(), limbo_mask.size(), stack.size(), never_used, pool_size));
      end
      for (int unsigned id = 0; id < pool_size; id++) begin
        places = held.exists(id) + limbo_mask.exists(id) + stacked.exists(id) + (id >= bump);
        if (places != 1) begin
          tb_log::fail($sformatf("%s: id %0d is in %0d places", phase, id, places));
          break;
        end
      end
      if (stack.size() != stacked.size()) begin
        tb_log::fail($sformatf("%s: stack holds an id twice", phase));
      end
      if (vif.mem_fe_alloc_status.stack_depth != 32'(stack.size()) ||
          vif.mem_fe_alloc_status.limbo_count != 7'(limbo_mask.size()) ||
          vif.mem_fe_alloc_status.bump != 32'(bump)) begin
        tb_log::fail($sformatf("%s: status depth %0d limbo %0d bump %0d, expected %0d %0d %0d",
                               phase,
                               vif.mem_fe_alloc_status.stack_depth,
                               vif.mem_fe_alloc_status.limbo_count, vif.mem_fe_alloc_status.bump,
                               stack.size(), limbo_mask.size(), bump));
      end
    endfunction

    // An answer comes exactly one cycle after its request, and never otherwise
    function void check_answer(string name, bit ok, bit open, bit known, bit expect_ok);
      if (!open && ok) begin
        tb_log::fail($sformatf("%s answered without a request in the last cycle", name));
      end else if (open && known && ok != expect_ok) begin
        tb_log::fail($sformatf("%s answered %0d, expected %0d", name, ok, expect_ok));
      end
    endfunction

    task automatic step();
      bit reserve_valid = vif.upd_mem_reserve_valid;
      longint count = vif.upd_mem_reserve_count;
      bit limbo_valid = vif.upd_mem_limbo_reserve_valid;
      longint limbo_count = vif.upd_mem_limbo_reserve_count;
      bit [NumContexts-1:0] active = vif.search_mem_pass_active;
      bit scan_reserve_valid = vif.scan_mem_reserve_valid;
      longint scan_count = vif.scan_mem_reserve_count;
      bit upd_alloc_take = vif.upd_mem_alloc_valid && vif.mem_upd_alloc_ready;
      bit scan_alloc_take = vif.scan_mem_alloc_valid && vif.mem_scan_alloc_ready;
      longint share;
      longint upd_told;
      longint scan_told;
      bit expect_quiet;
      bit expect_ok;
      bit free_held;
      bit free_next;
      int unsigned id;

      // Answers to the requests of the last cycle
      check_answer("reserve", vif.mem_upd_reserve_ok, upd_answer_open, upd_answer_known,
                   upd_answer_expect);
      if (upd_answer_open && !upd_answer_known && vif.mem_upd_reserve_ok) begin
        reserved += upd_answer_count;
      end
      check_answer("scan reserve", vif.mem_scan_reserve_ok, scan_answer_open, scan_answer_known,
                   scan_answer_expect);
      if (scan_answer_open && !scan_answer_known && vif.mem_scan_reserve_ok) begin
        scan_reserved += scan_answer_count;
      end
      check_answer("limbo reserve", vif.mem_upd_limbo_reserve_ok, limbo_answer_open, 1,
                   limbo_answer_expect);
      upd_answer_open = reserve_valid;
      upd_answer_known = (quiet == 0);
      upd_answer_count = count;
      scan_answer_open = scan_reserve_valid;
      scan_answer_known = (quiet == 0);
      scan_answer_count = scan_count;
      limbo_answer_open = limbo_valid;

      // Free count of the last cycle, saturated
      if (free_known) begin
        if (longint'(vif.mem_disp_pool_free) != free_expect) begin
          tb_log::fail($sformatf("dispatcher's free count %0d, expected %0d",
                                 vif.mem_disp_pool_free, free_expect));
        end
        if (free_expect == free_max()) free_saturated_cycles++;
        else free_exact_cycles++;
      end
      free_known = (quiet == 0);
      free_expect = (available() > free_max()) ? free_max() : available();
      if (quiet == 0 && available() == free_max()) free_at_edge++;
      if (quiet == 0 && available() == free_max() - 1) free_below_edge++;

      // Status and decisions, skipped while a recount settles
      if (quiet == 0) begin
        if (vif.mem_fe_alloc_status.bump != 32'(bump) ||
            vif.mem_fe_alloc_status.available != 32'(available()) ||
            vif.mem_fe_alloc_status.stack_depth != 32'(stack.size()) ||
            vif.mem_fe_alloc_status.limbo_count != 7'(limbo_mask.size())) begin
          tb_log::fail($sformatf(
                       "alloc status bump %0d available %0d depth %0d limbo %0d, expected %0d %0d %0d %0d",
                                 vif.mem_fe_alloc_status.bump, vif.mem_fe_alloc_status.available,
                                 vif.mem_fe_alloc_status.stack_depth,
                                 vif.mem_fe_alloc_status.limbo_count, bump, available(),
                                 stack.size(), limbo_mask.size()));
        end
        if (bump < pool_size) begin
          if (vif.mem_upd_alloc_ready != (reserved > 0)) tb_log::fail("alloc ready wrong");
        end else if (vif.mem_upd_alloc_ready && (reserved == 0 || stack.size() == 0)) begin
          tb_log::fail("alloc ready with nothing to hand out");
        end
        expect_ok = reserve_valid && (count <= available());
        upd_answer_expect = expect_ok;

        // The scan engine gets what the update engine leaves in the same cycle
        share = expect_ok ? count : 0;
        expect_ok = scan_reserve_valid && (scan_count + share <= available());
        scan_answer_expect = expect_ok;
        if (scan_reserve_valid && !expect_ok && scan_count <= available()) begin
          scan_refused_for_update++;
        end
        if (bump < pool_size) begin
          if (vif.mem_scan_alloc_ready != (scan_reserved > 0 && !upd_alloc_take)) begin
            tb_log::fail("scan alloc ready wrong");
          end
        end else if (vif.mem_scan_alloc_ready && (scan_reserved == 0 || stack.size() == 0)) begin
          tb_log::fail("scan alloc ready with nothing to hand out");
        end
      end else begin
        quiet--;
      end
      if (vif.mem_upd_free_ready != (limbo_reserved > 0)) tb_log::fail("free ready wrong");
      expect_quiet = (reserved == 0) && (scan_reserved == 0) && (limbo_mask.size() == 0);
      if (vif.mem_upd_pool_quiet != expect_quiet) begin
        tb_log::fail($sformatf("pool quiet %0d with %0d and %0d reserved and %0d in limbo",
                               vif.mem_upd_pool_quiet, reserved, scan_reserved, limbo_mask.size()));
      end
      quiet_checks++;
      quiet_cycles += expect_quiet;

      // The dispatcher's copy is a cycle late
      if (quiet_known && vif.mem_disp_pool_quiet != quiet_expect) begin
        tb_log::fail($sformatf("dispatcher's pool quiet %0d, expected %0d", vif.mem_disp_pool_quiet,
                               quiet_expect));
      end
      quiet_known = 1;
      quiet_expect = expect_quiet;
      if (upd_alloc_take && scan_alloc_take) tb_log::fail("both engines took an id in one cycle");
      both_alloc_cycles += (vif.upd_mem_alloc_valid && vif.scan_mem_alloc_valid);
      limbo_answer_expect = limbo_valid && (limbo_count <= limbo_room());
      if (bump >= pool_size && stack.size() == 0 && limbo_mask.size() == 0) exhausted_cycles++;
      if (limbo_room() == 0) limbo_full_cycles++;

      // Invalidation of an id that a set-engine write left stale, or else only
      // of a limbo id whose readers are gone
      if (vif.mem_cache_inval_valid) begin
        id = vif.mem_cache_inval_id;
        if (writer != null && writer.scan_stale.exists(id)) begin
          if (vif.cache_mem_inval_ready) writer.scan_invalidated(id);
        end else if (!limbo_mask.exists(id) || limbo_clean[id]) begin
          tb_log::fail($sformatf("invalidation of id %0d, which is not waiting in limbo", id));
        end else if (limbo_mask[id] != 0) begin
          tb_log::fail($sformatf("invalidation of id %0d while contexts %h may hold it", id,
                                 limbo_mask[id]));
        end else if (vif.cache_mem_inval_ready) begin
          limbo_clean[id] = 1;
          invals++;
          dead_invals += wb_pending(id);
        end
      end

      // Context bits of limbo ids fall with their passes
      foreach (limbo_mask[node]) limbo_mask[node] &= active;

      // Free of a held id, its mask the passes of this cycle
      if (vif.upd_mem_free_valid && vif.mem_upd_free_ready) begin
        id = vif.upd_mem_free_id;
        if (!held.exists(id)) tb_log::fail($sformatf("free of id %0d, which is not held", id));
        take_held(id);
        limbo_mask[id] = active;
        limbo_clean[id] = 0;
        limbo_reserved--;
        frees++;
      end
      free_held = vif.upd_mem_free_valid && !vif.mem_upd_free_ready;
      if (limbo_valid && limbo_answer_expect) begin
        limbo_reserved += limbo_count;
        limbo_reserves_ok++;
      end else if (limbo_valid) begin
        limbo_reserves_refused++;
      end
      if (vif.upd_mem_limbo_unreserve_valid) limbo_reserved -= vif.upd_mem_limbo_unreserve_count;

      if (vif.fe_mem_bump_write_valid) begin
        bump_written(vif.fe_mem_bump_write);
        quiet = 2;
      end
      if (vif.fe_mem_stack_write_valid) begin
        if (vif.fe_mem_stack_write != 32'(stack.size())) begin
          tb_log::fail("depth written is not the model's");
        end
        quiet = 2;
      end
      if (reserve_valid && upd_answer_known && upd_answer_expect) begin
        reserved += count;
        reserves_ok++;
      end else if (reserve_valid) begin
        reserves_refused++;
      end
      if (vif.upd_mem_unreserve_valid) reserved -= vif.upd_mem_unreserve_count;
      if (scan_reserve_valid && scan_answer_known && scan_answer_expect) begin
        scan_reserved += scan_count;
        scan_reserves_ok++;
        both_reserves_ok += (reserve_valid && upd_answer_expect);
      end else if (scan_reserve_valid) begin
        scan_reserves_refused++;
      end
      if (vif.scan_mem_unreserve_valid) scan_reserved -= vif.scan_mem_unreserve_count;

      if (upd_alloc_take) begin
        take_alloc(vif.mem_upd_alloc_id);
        reserved--;
      end
      if (scan_alloc_take) begin
        take_alloc(vif.mem_scan_alloc_id);
        scan_reserved--;
        scan_allocs++;
      end

      // Release to the stack, watched inside the unit. A pop in the same cycle takes the old top.
      if (vif.watch_push) begin
        id = vif.watch_push_id;
        if (!limbo_mask.exists(id)) begin
          tb_log::fail($sformatf("id %0d pushed on the stack but not in limbo", id));
        end else begin
          if (limbo_mask[id] != 0 || !limbo_clean[id] || wb_pending(id)) begin
            tb_log::fail($sformatf(
                         "id %0d left limbo with mask %h, invalidated %0d, write-back pending %0d",
                                   id, limbo_mask[id], limbo_clean[id], wb_pending(id)));
          end
          limbo_mask.delete(id);
          limbo_clean.delete(id);
        end
        if (stacked.exists(id)) tb_log::fail($sformatf("id %0d pushed twice", id));
        stack.push_back(id);
        stacked[id] = 1;
        releases++;
      end

      // Next requests, within the protocol of the update engine
      vif.fe_mem_bump_write_valid <= 0;
      vif.fe_mem_stack_write_valid <= 0;
      vif.upd_mem_reserve_valid <= 0;
      vif.upd_mem_unreserve_valid <= 0;
      vif.upd_mem_alloc_valid <= 0;
      vif.scan_mem_reserve_valid <= 0;
      vif.scan_mem_unreserve_valid <= 0;
      vif.scan_mem_alloc_valid <= 0;
      vif.upd_mem_limbo_reserve_valid <= 0;
      vif.upd_mem_limbo_unreserve_valid <= 0;
      vif.fe_mem_flush_start <= flush_request;
      flush_request = 0;
      if (bump_request >= 0) begin
        vif.fe_mem_bump_write_valid <= 1;
        vif.fe_mem_bump_write <= 32'(bump_request);
        bump_request = -1;
      end else if (depth_request >= 0) begin
        vif.fe_mem_stack_write_valid <= 1;
        vif.fe_mem_stack_write <= 32'(depth_request);
        depth_request = -1;
      end
      if (upd_reserve_request >= 0) begin
        vif.upd_mem_reserve_valid <= 1;
        vif.upd_mem_reserve_count <= 32'(upd_reserve_request);
        upd_reserve_request = -1;
      end
      if (scan_reserve_request >= 0) begin
        vif.scan_mem_reserve_valid <= 1;
        vif.scan_mem_reserve_count <= 32'(scan_reserve_request);
        scan_reserve_request = -1;
      end
      if (upd_unreserve_request >= 0) begin
        vif.upd_mem_unreserve_valid <= 1;
        vif.upd_mem_unreserve_count <= 32'(upd_unreserve_request);
        upd_unreserve_request = -1;
      end
      if (scan_unreserve_request >= 0) begin
        vif.scan_mem_unreserve_valid <= 1;
        vif.scan_mem_unreserve_count <= 32'(scan_unreserve_request);
        scan_unreserve_request = -1;
      end
      if (both_alloc_request) begin
        vif.upd_mem_alloc_valid  <= (reserved > 0);
        vif.scan_mem_alloc_valid <= (scan_reserved > 0);
        both_alloc_request = 0;
      end
      vif.cache_mem_inval_ready <= chance(inval_ready_pct);
      for (int context_idx = 0; context_idx < NumContexts; context_idx++) begin
        if (!passes) active[context_idx] = 0;
        else if (active[context_idx]) active[context_idx] = !chance(pass_fall_pct);
        else active[context_idx] = chance(pass_rise_pct);
      end
      vif.search_mem_pass_active <= active;
      if (!free_held) vif.upd_mem_free_valid <= 0;
      // A requester never counts on a grant whose answer is still on its way, and the scan
      // engine sends nothing while its answer is open
      upd_told = reserved - ((reserve_valid && upd_answer_known && upd_answer_expect) ? count : 0);
      scan_told = scan_reserved -
          ((scan_reserve_valid && scan_answer_known && scan_answer_expect) ? scan_count : 0);
      if (enable && quiet == 0) begin
        if (chance(reserve_pct)) begin
          vif.upd_mem_reserve_valid <= 1;
          vif.upd_mem_reserve_count <= 32'($urandom % 8 + ((chance(5) != 0) ? available() : 0));
        end
        if (upd_told > 0 && chance(unreserve_pct)) begin
          vif.upd_mem_unreserve_valid <= 1;
          vif.upd_mem_unreserve_count <= 32'($urandom % (upd_told + 1));
        end else if (upd_told > 0 && chance(alloc_pct)) begin
          vif.upd_mem_alloc_valid <= 1;
        end
        if (chance(limbo_reserve_pct)) begin
          vif.upd_mem_limbo_reserve_valid <= 1;
          vif.upd_mem_limbo_reserve_count <= 7'(1 + $urandom % 9 + ((chance(3) != 0) ? 40 : 0));
        end
        // The scan engine mirrors the update engine's mix
        if (!scan_reserve_valid && chance(reserve_pct)) begin
          vif.scan_mem_reserve_valid <= 1;
          vif.scan_mem_reserve_count <= 32'($urandom % 8 + ((chance(5) != 0) ? available() : 0));
        end
        if (!scan_reserve_valid && scan_told > 0 && chance(unreserve_pct)) begin
          vif.scan_mem_unreserve_valid <= 1;
          vif.scan_mem_unreserve_count <= 32'($urandom % (scan_told + 1));
        end else if (scan_told > 0 && chance(alloc_pct)) begin
          vif.scan_mem_alloc_valid <= 1;
        end
        free_next = free_held;
        if (!free_held && limbo_reserved > 0 && held_list.size() != 0 && chance(free_pct)) begin
          id = pick_free();
          if (writer == null || writer.scan_next_id != int'(id)) begin
            vif.upd_mem_free_valid <= 1;
            vif.upd_mem_free_id <= id;
            free_next = 1;
          end
        end

        // A reservation that a free on the port will spend is not given back
        if (limbo_reserved > free_next && chance(unreserve_pct / 3)) begin
          vif.upd_mem_limbo_unreserve_valid <= 1;
          vif.upd_mem_limbo_unreserve_count <= 7'($urandom % (limbo_reserved - free_next + 1));
        end
      end
    endtask
  endclass

endpackage
