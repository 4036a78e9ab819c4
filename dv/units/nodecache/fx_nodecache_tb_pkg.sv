// Reference models and stimulus of the node cache unit testbench
package fx_nodecache_tb_pkg;
  import fx_pkg::*;

  typedef bit [NodeBits-1:0] node_bits_t;

  // Node request ports of the cache
  typedef enum int {
    PortSearch,
    PortUpdate,
    PortScan
  } port_e;

  localparam int unsigned NumPorts = 3;

  typedef enum int {
    ClientIdle,
    ClientWant,
    ClientWait,
    ClientParked
  } client_state_e;

  int unsigned tb_errors;

  function automatic void report(string message);
    tb_errors++;
    $error("%s", message);
  endfunction

  function automatic int unsigned pick(int unsigned limit);
    return (limit == 0) ? 0 : ($urandom % limit);
  endfunction

  function automatic node_bits_t random_node(bit [TreeIdWidth-1:0] tree,
                                             bit [LevelWidth-1:0] level);
    fx_node_t node;
    for (int word = 0; word < NodeBits / 32; word++) begin
      node[word*32+:32] = $urandom;
    end
    node.header.tree = tree;
    node.header.tree_pad = '0;
    node.header.level = level;
    node.header.level_pad = '0;
    node.header.reserved = '0;
    return node;
  endfunction

  // Most nodes are leaves, as in a real tree
  function automatic bit [LevelWidth-1:0] random_level();
    int unsigned choice;
    choice = pick(100);
    return (choice < 70) ? 0 : (choice < 85) ? 1 : (choice < 95) ? 2 : 3;
  endfunction

  function automatic bit pin_rule(fx_tree_entry_t entry, bit [LevelWidth-1:0] level);
    return entry.pin && (int'(level) + 2 >= int'(entry.height));
  endfunction

  // Tree table and path cache, one call per clock edge
  class fx_nodecache_tree_model;
    fx_tree_entry_t entry[NumTrees];
    bit path_valid[NumTrees];
    fx_path_entry_t path[NumTrees];
    int unsigned stores;
    int unsigned refusals;
    int unsigned collisions;
    bit search_path_idle;

    function new();
      for (int tree = 0; tree < NumTrees; tree++) begin
        entry[tree] = '{root: NodeNone, height: '0, version: '0, busy: '0, pin: 1'b1};
        path_valid[tree] = 1'b0;
        path[tree] = '0;
      end
    endfunction

    function void change(fx_tree_update_t update);
      int tree;
      tree = update.tree;
      if (update.set_root) begin
        entry[tree].root   = update.root;
        entry[tree].height = update.height;
      end
      if (update.begin_change) begin
        entry[tree].version++;
        entry[tree].busy++;
        path_valid[tree] = 1'b0;
      end
      if (update.end_change) begin
        entry[tree].busy--;
      end
    endfunction

    function void clock(bit read_valid, bit write_valid, fx_path_write_t write, bit update_valid,
                        fx_tree_update_t update, bit publish_valid, fx_tree_update_t publish,
                        bit fe_valid, bit [TreeIdWidth-1:0] fe_sel, fx_tree_write_t fe_write);
      int tree;
      // The update and scan reads get the path only in a cycle without
      // search path traffic
      search_path_idle = !read_valid && !write_valid;
      if (write_valid) begin
        tree = write.tree;
        if ((entry[tree].version != write.start_version) || write.start_busy ||
            (entry[tree].busy != 0)) begin
          refusals++;
        end else if (read_valid) begin
          collisions++;
        end else begin
          path[tree].version = write.start_version;
          path[tree].levels  = write.levels;
          path_valid[tree]   = 1'b1;
          stores++;
        end
      end
      if (update_valid) begin
        change(update);
      end
      if (publish_valid) begin
        change(publish);
      end
      if (fe_valid) begin
        entry[fe_sel].root = fe_write.root;
        entry[fe_sel].height = fe_write.height;
        entry[fe_sel].pin = fe_write.pin;
        entry[fe_sel].version++;
        path_valid[fe_sel] = 1'b0;
      end
    endfunction

    function fx_tree_read_t read(int tree, bit path_read);
      fx_tree_read_t result;
      result.tree = entry[tree];
      result.path = (path_read && path_valid[tree]) ? path[tree] : '0;
      return result;
    endfunction
  endclass

  // Memory unit: node image, node reads with random latency, write-backs
  class fx_nodecache_mem_model;
    typedef struct {
      int unsigned mshr;
      bit [NodeIdWidth-1:0] id;
      node_bits_t data;
      bit error;
      longint unsigned due;
      int unsigned next_bank;
    } read_t;

    node_bits_t dram[bit [NodeIdWidth-1:0]];
    read_t reads[$];
    longint unsigned cycle;
    bit fill_valid;
    fx_fill_t fill;
    bit miss_ready;
    bit wb_ready;
    int unsigned error_percent;
    int unsigned latency_max;
    int unsigned miss_ready_percent;
    int unsigned wb_ready_percent;
    int unsigned fill_percent;
    int unsigned wb_stall_percent;
    int unsigned wb_stall_max;
    int unsigned wb_stall;
    int unsigned wb_stalls;
    int unsigned misses;
    int unsigned misses_of[bit [NodeIdWidth-1:0]];
    int unsigned fill_errors;
    int unsigned writebacks;

    function new();
      error_percent = 3;
      latency_max = 20 + pick(80);
      miss_ready_percent = 50 + pick(51);
      wb_ready_percent = 30 + pick(71);
      fill_percent = 50 + pick(51);
      wb_stall_percent = 2 + pick(4);
      wb_stall_max = 16 + pick(49);
    endfunction

    function void take_miss(fx_miss_t miss);
      read_t read;
      foreach (reads[index]) begin
        if (reads[index].mshr == miss.mshr) begin
          report($sformatf("miss slot %0d reused before its fill finished", miss.mshr));
        end
        if (reads[index].id == miss.id) begin
          report($sformatf("second miss on node %0h while one is outstanding", miss.id));
        end
      end
      if (!dram.exists(miss.id)) begin
        report($sformatf("miss on node %0h that the test never named", miss.id));
        return;
      end
      read.mshr = miss.mshr;
      read.id = miss.id;
      read.error = pick(100) < error_percent;
      read.data = read.error ? random_node(0, 0) : dram[miss.id];
      read.due = cycle + 2 + pick(latency_max);
      read.next_bank = 0;
      reads.push_back(read);
      misses++;
      misses_of[miss.id] = misses_of.exists(miss.id) ? misses_of[miss.id] + 1 : 1;
    endfunction

    function void take_fill();
      foreach (reads[index]) begin
        if (reads[index].mshr == fill.mshr) begin
          reads[index].next_bank++;
          if (fill.last) begin
            fill_errors += fill.error;
            reads.delete(index);
          end
          break;
        end
      end
      fill_valid = 1'b0;
    endfunction

    function void take_writeback(fx_writeback_t writeback);
      dram[writeback.id] = writeback.node;
      writebacks++;
    endfunction

    // Next cycle's outputs
    function void drive(bit enable);
      int candidates[$];
      int choice;
      // Write-backs also stall for long stretches, so that a miss shown
      // ahead of its victim's write-back reaches memory first and reads
      // the stale image
      if (wb_stall != 0) begin
        wb_stall--;
      end else if (pick(100) < wb_stall_percent) begin
        wb_stall = 1 + pick(wb_stall_max);
        wb_stalls++;
      end
      miss_ready = enable && (pick(100) < miss_ready_percent);
      wb_ready   = enable && (wb_stall == 0) && (pick(100) < wb_ready_percent);
      if (fill_valid || !enable || (pick(100) >= fill_percent)) begin
        return;
      end
      foreach (reads[index]) begin
        if (reads[index].due <= cycle) begin
          candidates.push_back(index);
        end
      end
      if (candidates.size() == 0) begin
        return;
      end
      choice = candidates[pick(candidates.size())];
      fill.mshr = MshrIdxWidth'(reads[choice].mshr);
      fill.bank = BankIdxWidth'(reads[choice].next_bank);
      fill.last = (reads[choice].next_bank == NumBanks - 1);
      fill.error = fill.last && reads[choice].error;
      fill.data = reads[choice].data[reads[choice].next_bank*BankBits+:BankBits];
      fill_valid = 1'b1;
    endfunction

    function bit idle();
      return (reads.size() == 0) && !fill_valid;
    endfunction
  endclass

  // Requesters, update traffic, tree traffic and the reference node image
  class fx_nodecache_env;
    localparam int unsigned NumSearchClients = 24;
    localparam int unsigned NumUpdateClients = 4;
    localparam int unsigned NumScanClients = 4;
    localparam int unsigned NumClients = NumSearchClients + NumUpdateClients + NumScanClients;

    virtual fx_nodecache_tb_if vif;
    fx_nodecache_tree_model trees;
    fx_nodecache_mem_model mem;

    localparam int unsigned ProgressCycles = 2000;

    bit [NodeIdWidth-1:0] ids[$];
    bit [NodeIdWidth-1:0] hot_ids[$];
    node_bits_t golden[bit [NodeIdWidth-1:0]];
    bit modified[bit [NodeIdWidth-1:0]];

    // Images of the changes that may not have been written back yet, oldest
    // first, and how many of the newest are certainly not written back
    node_bits_t unwritten[bit [NodeIdWidth-1:0]][$];
    int unsigned surely_unwritten[bit [NodeIdWidth-1:0]];

    client_state_e state[NumClients];
    bit [NodeIdWidth-1:0] client_id[NumClients];
    int unsigned delay[NumClients];
    node_bits_t expect_node[NumClients];
    longint unsigned due[NumClients];
    int client_of[NumRequesters];
    fx_node_rsp_e last_outcome[NumClients];
    bit last_error[NumClients];
    int unsigned waiting[NumClients];
    int unsigned access_parks[NumClients];
    int unsigned access_retries[NumClients];
    int unsigned longest_parks;
    int unsigned longest_retries;
    int unsigned longest_wait;
    bit progress_on;
    int active[NumPorts];
    fx_node_req_t request[NumPorts];

    bit traffic_on;
    bit saturate;
    bit tree_traffic_on;
    bit flush_pulse;
    longint unsigned cycle;
    int unsigned count_percent;
    int unsigned write_percent;
    bit count_valid;
    fx_count_add_t count;
    bit write_valid;
    fx_node_write_t write;
    fx_tree_write_t setup_write[$];
    bit [TreeIdWidth-1:0] setup_sel[$];
    bit inval_valid;
    bit [NodeIdWidth-1:0] inval_id;
    int unsigned invals;

    fx_tree_read_t tree_expect[NumPorts][$];
    longint unsigned tree_due[NumPorts][$];
    bit [TreeIdWidth-1:0] fe_sel_prev;

    int unsigned accepts;
    int unsigned hits;
    int unsigned port_hits[NumPorts];
    int unsigned port_parks[NumPorts];
    int unsigned parks;
    int unsigned retries;
    int unsigned wakes;
    int unsigned wake_errors;
    int unsigned shared_wakes;
    int unsigned count_adds;
    int unsigned node_writes;
    int unsigned tree_reads;
    int unsigned port_tree_reads[NumPorts];
    int unsigned port_paths[NumPorts];
    int unsigned publishes;
    int unsigned double_changes;
    int unsigned fe_reads;

    function new(virtual fx_nodecache_tb_if vif);
      int unsigned sets;
      int unsigned tags;
      this.vif = vif;
      trees = new();
      mem = new();
      count_percent = 2 + pick(6);
      write_percent = 1 + pick(4);

      // Nodes crowd a few sets, so lines are evicted often
      sets = 8 + pick(9);
      tags = 9 + pick(8);
      for (int set = 0; set < sets; set++) begin
        for (int tag = 0; tag < tags; tag++) begin
          bit [NodeIdWidth-1:0] id;
          id = {NodeIdWidth'(tag + 1)} << SetIdxWidth | NodeIdWidth'((set * 5 + 3) % CacheSets);
          ids.push_back(id);
          golden[id]   = random_node(TreeIdWidth'(pick(8)), random_level());
          mem.dram[id] = golden[id];
        end
      end

      // Three nodes in every set fit in the cache next to the crowded sets
      for (int set = 0; set < CacheSets; set++) begin
        for (int tag = 0; tag < 3; tag++) begin
          bit [NodeIdWidth-1:0] id;
          id = {NodeIdWidth'(tag + 1000)} << SetIdxWidth | NodeIdWidth'(set);
          hot_ids.push_back(id);
          golden[id]   = random_node(TreeIdWidth'(pick(8)), random_level());
          mem.dram[id] = golden[id];
        end
      end

      // Trees 0 to 7 hold the nodes, with heights 2 to 5 and tree 5 unpinned
      for (int tree = 0; tree < 8; tree++) begin
        fx_tree_write_t setup;
        setup.root = $urandom;
        setup.height = HeightWidth'(2 + tree % 4);
        setup.pin = (tree != 5);
        setup_write.push_back(setup);
        setup_sel.push_back(TreeIdWidth'(tree));
      end

      for (int requester = 0; requester < NumRequesters; requester++) begin
        client_of[requester] = -1;
      end
      for (int client = 0; client < NumClients; client++) begin
        client_of[requester_of(client)] = client;
        state[client] = ClientIdle;
        client_id[client] = ids[pick(ids.size())];
        delay[client] = pick(8);
        waiting[client] = 0;
      end
      foreach (active[port]) begin
        active[port] = -1;
      end
    endfunction

    // Contexts on the search port, update slots and scan requesters above them
    function int requester_of(int client);
      int update_requesters[NumUpdateClients] = '{32, 35, 37, 39};
      int scan_requesters  [  NumScanClients] = '{48, 53, 58, 63};
      if (client < NumSearchClients) begin
        return client;
      end else if (client < NumSearchClients + NumUpdateClients) begin
        return update_requesters[client-NumSearchClients];
      end
      return scan_requesters[client-NumSearchClients-NumUpdateClients];
    endfunction

    function port_e port_of(int client);
      if (client < NumSearchClients) begin
        return PortSearch;
      end else if (client < NumSearchClients + NumUpdateClients) begin
        return PortUpdate;
      end
      return PortScan;
    endfunction

    // Pause after a hit, the same on every port. The update and scan ports
    // win the slot at this rate, which the eviction guard has to survive.
    function int unsigned pause_after_hit();
      return pick(6);
    endfunction

    function bit [NodeIdWidth-1:0] next_id(bit [NodeIdWidth-1:0] previous);
      int unsigned choice;
      choice = pick(100);
      if (choice < 60) begin
        return hot_ids[pick(hot_ids.size())];
      end else if (choice < 75) begin
        return ids[pick(ids.size()<16?ids.size() : 16)];
      end else if (choice < 90) begin
        return ids[pick(ids.size())];
      end
      return previous;
    endfunction

    function void finish_access(int client);
      if (waiting[client] > longest_wait) begin
        longest_wait = waiting[client];
        longest_parks = access_parks[client];
        longest_retries = access_retries[client];
      end
      waiting[client] = 0;
      access_parks[client] = 0;
      access_retries[client] = 0;
    endfunction

    function void note_change(bit [NodeIdWidth-1:0] id);
      unwritten[id].push_back(golden[id]);
      surely_unwritten[id] = surely_unwritten.exists(id) ? surely_unwritten[id] + 1 : 1;
    endfunction

    // A write-back carries the node as of some change not yet written. Equal
    // images of several changes leave it open which one, so the changes up
    // to the first match count as written and those after the last match as
    // certainly unwritten.
    function void check_writeback(fx_writeback_t writeback);
      int first;
      int last;
      int size;
      node_bits_t images[$];
      if (!unwritten.exists(writeback.id) || (unwritten[writeback.id].size() == 0)) begin
        report($sformatf("write-back of node %0h that is not dirty", writeback.id));
        return;
      end
      images = unwritten[writeback.id];
      size   = images.size();
      first  = -1;
      last   = -1;
      foreach (images[index]) begin
        if (images[index] === writeback.node) begin
          if (first < 0) begin
            first = index;
          end
          last = index;
        end
      end
      if (first < 0) begin
        report($sformatf(
               "write-back of node %0h matches none of its unwritten changes", writeback.id));
        return;
      end
      repeat (first + 1) void'(unwritten[writeback.id].pop_front());
      surely_unwritten[writeback.id] = size - 1 - last;
    endfunction

    // After a flush no node may hold a change that was certainly not written
    function int unsigned check_flushed();
      int unsigned left;
      left = 0;
      foreach (surely_unwritten[id]) begin
        if (surely_unwritten[id] != 0) begin
          left++;
          report($sformatf("flush left node %0h dirty", id));
        end
      end
      return left;
    endfunction

    // Response of one port, checked against the requester's access
    function void take_response(port_e port, fx_node_rsp_t rsp);
      int client;
      int requester;
      requester = rsp.requester;
      client = client_of[requester];
      if ((client < 0) || (port_of(
              client
          ) != port) || (state[client] != ClientWait) || (due[client] != cycle)) begin
        report($sformatf("unexpected response on port %s for requester %0d", port.name(), requester
               ));
        return;
      end
      last_outcome[client] = rsp.outcome;
      unique case (rsp.outcome)
        RspHit: begin
          if (rsp.node !== expect_node[client]) begin
            report($sformatf(
                   "node %0h returned to requester %0d differs from the reference",
                   client_id[client],
                   requester
                   ));
          end
          hits++;
          port_hits[port]++;
          finish_access(client);
          state[client] = ClientIdle;
          if (saturate && (port != PortSearch)) begin
            client_id[client] = hot_ids[pick(hot_ids.size())];
            delay[client] = 0;
          end else begin
            client_id[client] = next_id(client_id[client]);
            delay[client] = pause_after_hit();
          end
        end
        RspParked: begin
          parks++;
          port_parks[port]++;
          access_parks[client]++;
          state[client] = ClientParked;
        end
        RspRetry: begin
          retries++;
          access_retries[client]++;
          state[client] = ClientIdle;
          delay[client] = (saturate && (port != PortSearch)) ? 0 : 4 + pick(40);
        end
        default: report("response with an unknown outcome");
      endcase
    endfunction

    function void take_request(port_e port);
      int client;
      client = active[port];
      if (client < 0) begin
        report($sformatf("request taken on port %s that shows none", port.name()));
        return;
      end
      state[client] = ClientWait;
      due[client] = cycle + 4;
      expect_node[client] = golden[client_id[client]];
      active[port] = -1;
      accepts++;
    endfunction

    function void check_tree_read(port_e port, fx_tree_read_t result);
      fx_tree_read_t expected;
      if ((tree_due[port].size() == 0) || (tree_due[port][0] != cycle)) begin
        return;
      end
      expected = tree_expect[port].pop_front();
      void'(tree_due[port].pop_front());
      if (result !== expected) begin
        report($sformatf(
               "tree read on port %s differs: got %p expected %p", port.name(), result, expected));
      end
      tree_reads++;
      port_tree_reads[port]++;
      port_paths[port] += (expected.path != '0);
    endfunction

    // Handshakes of one clock edge, with the values that the design saw
    function void sample ();
      int client;
      int requester;
      int woken;
      cycle++;
      mem.cycle = cycle;

      // Node responses
      if (vif.cache_search_rsp_valid) begin
        take_response(PortSearch, vif.cache_search_rsp);
      end
      if (vif.cache_upd_rsp_valid) begin
        take_response(PortUpdate, vif.cache_upd_rsp);
      end
      if (vif.cache_scan_rsp_valid) begin
        take_response(PortScan, vif.cache_scan_rsp);
      end

      // Wake
      if (vif.cache_wake_valid) begin
        woken = 0;
        for (requester = 0; requester < NumRequesters; requester++) begin
          if (vif.cache_wake.mask[requester]) begin
            woken++;
            client = client_of[requester];
            if ((client < 0) || (state[client] != ClientParked)) begin
              report($sformatf("wake for requester %0d that is not parked", requester));
            end else begin
              wakes++;
              wake_errors += vif.cache_wake.error;
              last_error[client] = vif.cache_wake.error;
              if (vif.cache_wake.error) begin
                finish_access(client);
              end
              state[client] = ClientIdle;
              delay[client] = pick(3);
            end
          end
        end
        shared_wakes += (woken > 1);
      end

      // Node requests, taken ahead of count-adds and node writes of the same edge
      if (vif.search_cache_req_valid && vif.cache_search_req_ready) begin
        take_request(PortSearch);
      end
      if (vif.upd_cache_req_valid && vif.cache_upd_req_ready) begin
        take_request(PortUpdate);
      end
      if (vif.scan_cache_req_valid && vif.cache_scan_req_ready) begin
        take_request(PortScan);
      end

      if (count_valid && vif.cache_upd_count_add_ready) begin
        fx_node_t node;
        node = golden[count.id];
        node.header.count += count.delta;
        node.entries[count.entry].value[ValueWidth-1-:CountWidth] += count.delta;
        golden[count.id]   = node;
        modified[count.id] = 1'b1;
        note_change(count.id);
        count_valid = 1'b0;
        count_adds++;
      end

      if (write_valid && vif.cache_upd_write_ready) begin
        golden[write.id]   = write.node;
        modified[write.id] = 1'b1;
        note_change(write.id);
        write_valid = 1'b0;
        node_writes++;
      end

      // Memory side
      if (vif.cache_mem_miss_valid && vif.mem_cache_miss_ready) begin
        mem.take_miss(vif.cache_mem_miss);
      end
      if (vif.mem_cache_fill_valid && vif.cache_mem_fill_ready) begin
        mem.take_fill();
      end
      if (vif.cache_mem_wb_valid && vif.mem_cache_wb_ready) begin
        if (!modified.exists(vif.cache_mem_wb.id)) begin
          report($sformatf("write-back of node %0h that was never changed", vif.cache_mem_wb.id));
        end
        check_writeback(vif.cache_mem_wb);
        mem.take_writeback(vif.cache_mem_wb);
      end

      // Invalidation drops the cached node, later reads see memory
      if (vif.mem_cache_inval_valid && vif.cache_mem_inval_ready) begin
        if (golden.exists(vif.mem_cache_inval_id)) begin
          golden[vif.mem_cache_inval_id] = mem.dram[vif.mem_cache_inval_id];
        end
        unwritten.delete(vif.mem_cache_inval_id);
        surely_unwritten.delete(vif.mem_cache_inval_id);
        inval_valid = 1'b0;
        invals++;
      end

      // Every requester finishes an access within a bound while traffic runs
      if (progress_on) begin
        for (client = 0; client < NumClients; client++) begin
          waiting[client]++;
          if (waiting[client] == ProgressCycles) begin
            report($sformatf(
                   "requester %0d finished no access of node %0h in %0d cycles",
                   requester_of(
                       client
                   ),
                   client_id[client],
                   ProgressCycles
                   ));
          end
        end
      end

      // Tree table view of the previous cycle's selection
      if (vif.cache_fe_tree_read !== trees.entry[fe_sel_prev]) begin
        report($sformatf("tree table register view of tree %0d differs", fe_sel_prev));
      end
      fe_reads++;
      fe_sel_prev = vif.fe_cache_tree_sel;

      // Tree reads two cycles after their request
      check_tree_read(PortSearch, vif.cache_search_tree_read);
      check_tree_read(PortUpdate, vif.cache_upd_tree_read);
      check_tree_read(PortScan, vif.cache_scan_tree_read);

      trees.clock(vif.search_cache_tree_read_valid, vif.search_cache_path_write_valid,
                  vif.search_cache_path_write, vif.upd_cache_tree_update_valid,
                  vif.upd_cache_tree_update, vif.scan_cache_tree_update_valid,
                  vif.scan_cache_tree_update, vif.fe_cache_tree_write_valid, vif.fe_cache_tree_sel,
                  vif.fe_cache_tree_write);
      publishes += vif.scan_cache_tree_update_valid;
      double_changes += vif.upd_cache_tree_update_valid && vif.scan_cache_tree_update_valid;
      if (vif.search_cache_tree_read_valid) begin
        tree_expect[PortSearch].push_back(trees.read(vif.search_cache_tree_read_tree, 1'b1));
        tree_due[PortSearch].push_back(cycle + 2);
      end
      if (vif.upd_cache_tree_read_valid) begin
        tree_expect[PortUpdate].push_back(trees.read(
                                          vif.upd_cache_tree_read_tree, trees.search_path_idle));
        tree_due[PortUpdate].push_back(cycle + 2);
      end
      if (vif.scan_cache_tree_read_valid) begin
        tree_expect[PortScan].push_back(
            trees.read(
            vif.scan_cache_tree_read_tree, trees.search_path_idle && !vif.upd_cache_tree_read_valid
            ));
        tree_due[PortScan].push_back(cycle + 2);
      end
    endfunction

    // Inputs for the next clock edge
    function void drive();
      int start;
      int client;

      // Node requests, one requester shown until taken
      for (client = 0; client < NumClients; client++) begin
        if ((state[client] == ClientIdle) && traffic_on) begin
          if (delay[client] != 0) begin
            delay[client]--;
          end else begin
            state[client] = ClientWant;
          end
        end
      end
      // Oldest access first on each port, as the search unit arbitrates its
      // contexts. The update and scan ports hold their request until taken.
      foreach (active[port]) begin
        if (active[port] < 0) begin
          start = pick(NumClients);
          for (int step = 0; step < NumClients; step++) begin
            client = (start + step) % NumClients;
            if ((port_of(
                    client
                ) == port_e'(port)) && (state[client] == ClientWant) &&
                    ((active[port] < 0) || (waiting[client] > waiting[active[port]]))) begin
              active[port] = client;
            end
          end
          if (active[port] >= 0) begin
            request[port].requester = RequesterWidth'(requester_of(active[port]));
            request[port].kind = (port_e'(port) == PortUpdate) ? AccessLatchedRead : AccessRead;
            request[port].id = client_id[active[port]];
          end
        end
      end
      if (active[PortSearch] >= 0) begin
        request[PortSearch].kind = (pick(4) == 0) ? AccessLatchedRead : AccessRead;
      end
      vif.search_cache_req_valid = (active[PortSearch] >= 0);
      vif.search_cache_req = request[PortSearch];
      vif.upd_cache_req_valid = (active[PortUpdate] >= 0);
      vif.upd_cache_req = request[PortUpdate];
      vif.scan_cache_req_valid = (active[PortScan] >= 0);
      vif.scan_cache_req = request[PortScan];

      // Count-adds and node writes
      if (!count_valid && traffic_on && (pick(100) < (saturate ? 50 : count_percent))) begin
        count.id = (saturate && (pick(2) == 0)) ? request[PortSearch].id : next_id(ids[0]);
        count.entry = EntryIdxWidth'(pick(NodeEntries));
        count.delta = (pick(2) == 0) ? CountWidth'(pick(7)) - 3 : $urandom;
        count_valid = 1'b1;
      end
      if (!write_valid && traffic_on && (pick(100) < (saturate ? 20 : write_percent))) begin
        write.id = (saturate && (pick(2) == 0)) ? request[PortSearch].id : next_id(ids[0]);
        write.node = random_node(TreeIdWidth'(pick(8)), random_level());
        write_valid = 1'b1;
      end
      vif.upd_cache_count_add_valid = count_valid;
      vif.upd_cache_count_add = count;
      vif.upd_cache_write_valid = write_valid;
      vif.upd_cache_write = write;

      // Tree table and path cache
      drive_trees();

      // Memory unit
      mem.drive(1'b1);
      vif.mem_cache_miss_ready = mem.miss_ready;
      vif.mem_cache_wb_ready = mem.wb_ready;
      vif.mem_cache_fill_valid = mem.fill_valid;
      vif.mem_cache_fill = mem.fill;

      vif.mem_cache_inval_valid = inval_valid;
      vif.mem_cache_inval_id = inval_id;

      vif.fe_cache_flush_start = flush_pulse;
      flush_pulse = 1'b0;
    endfunction

    // Start or end of a structure change that keeps the busy count in range
    function void set_change(ref fx_tree_update_t update);
      int tree;
      tree = update.tree;
      if (trees.entry[tree].busy == 0) begin
        update.begin_change = 1'b1;
      end else if (trees.entry[tree].busy >= 3) begin
        update.end_change = 1'b1;
      end else begin
        update.begin_change = pick(2);
        update.end_change   = pick(2);
      end
    endfunction

    function void drive_trees();
      int tree;
      fx_path_write_t path_write;
      fx_tree_update_t update;

      vif.fe_cache_tree_write_valid = 1'b0;
      vif.fe_cache_tree_sel = TreeIdWidth'(pick(NumTrees));
      vif.fe_cache_tree_write = '0;
      vif.search_cache_tree_read_valid = 1'b0;
      vif.search_cache_tree_read_tree = '0;
      vif.search_cache_path_write_valid = 1'b0;
      vif.upd_cache_tree_read_valid = 1'b0;
      vif.upd_cache_tree_read_tree = '0;
      vif.scan_cache_tree_read_valid = 1'b0;
      vif.scan_cache_tree_read_tree = '0;
      vif.upd_cache_tree_update_valid = 1'b0;
      vif.upd_cache_tree_update = '0;
      vif.scan_cache_tree_update_valid = 1'b0;
      vif.scan_cache_tree_update = '0;

      if (setup_write.size() != 0) begin
        vif.fe_cache_tree_write_valid = 1'b1;
        vif.fe_cache_tree_sel = setup_sel.pop_front();
        vif.fe_cache_tree_write = setup_write.pop_front();
        return;
      end
      if (!tree_traffic_on) begin
        return;
      end

      vif.search_cache_tree_read_valid = pick(100) < 40;
      vif.search_cache_tree_read_tree = TreeIdWidth'(pick(16));
      vif.upd_cache_tree_read_valid = pick(100) < 30;
      vif.upd_cache_tree_read_tree = TreeIdWidth'(pick(16));
      vif.scan_cache_tree_read_valid = pick(100) < 30;
      vif.scan_cache_tree_read_tree = TreeIdWidth'(pick(16));

      // Paths of trees 0 to 15, mostly with the current version
      tree = pick(16);
      path_write.tree = TreeIdWidth'(tree);
      path_write.start_version = (pick(10) < 7) ? trees.entry[tree].version :
          trees.entry[tree].version - VersionWidth'(pick(2));
      path_write.start_busy = pick(10) == 0;
      for (int level = 0; level < PathLevels; level++) begin
        path_write.levels[level].valid = pick(4) != 0;
        path_write.levels[level].id = $urandom;
        path_write.levels[level].low_inf = pick(2);
        path_write.levels[level].high_inf = pick(2);
        path_write.levels[level].low_fence = {$urandom, $urandom};
        path_write.levels[level].high_fence = {$urandom, $urandom};
      end
      vif.search_cache_path_write_valid = pick(100) < 35;
      vif.search_cache_path_write = path_write;

      // Structure changes on trees 8 to 15, root changes above 15 only, so the
      // pin rule of trees 0 to 7 stays fixed
      if (pick(100) < 6) begin
        tree = 8 + pick(NumTrees - 8);
        update = '0;
        update.tree = TreeIdWidth'(tree);
        update.set_root = (tree >= 16) && (pick(2) == 0);
        update.root = $urandom;
        update.height = HeightWidth'(pick(MaxHeight + 1));
        set_change(update);
        vif.upd_cache_tree_update_valid = 1'b1;
        vif.upd_cache_tree_update = update;
      end

      // Publishes of set results on trees 16 and above, never on the tree the
      // update engine changes in the same cycle
      if (pick(100) < 5) begin
        do begin
          tree = 16 + pick(NumTrees - 16);
        end while (vif.upd_cache_tree_update_valid && (tree == vif.upd_cache_tree_update.tree));
        update = '0;
        update.tree = TreeIdWidth'(tree);
        update.set_root = 1'b1;
        update.root = $urandom;
        update.height = HeightWidth'(pick(MaxHeight + 1));
        if (pick(4) == 0) begin
          set_change(update);
        end
        vif.scan_cache_tree_update_valid = 1'b1;
        vif.scan_cache_tree_update = update;
      end
      if (pick(100) < 2) begin
        vif.fe_cache_tree_write_valid = 1'b1;
        vif.fe_cache_tree_sel = TreeIdWidth'(16 + pick(NumTrees - 16));
        vif.fe_cache_tree_write.root = $urandom;
        vif.fe_cache_tree_write.height = HeightWidth'(pick(MaxHeight + 1));
        vif.fe_cache_tree_write.pin = pick(2);
      end
    endfunction

    function bit quiet();
      bit result;
      // A count-add or node write taken by the cache may still wait in its
      // holding register, for a fill that no requester waits for
      result = !count_valid && !write_valid && !inval_valid && mem.idle() &&
          vif.cache_upd_count_add_ready && vif.cache_upd_write_ready;
      for (int port = 0; port < NumPorts; port++) begin
        result &= (active[port] < 0) && (tree_due[port].size() == 0);
      end
      for (int client = 0; client < NumClients; client++) begin
        result &= (state[client] == ClientIdle);
      end
      return result;
    endfunction

    // After a flush every node in memory must equal the reference image
    function int unsigned compare_memory();
      int unsigned mismatches;
      mismatches = 0;
      foreach (golden[id]) begin
        if (mem.dram[id] !== golden[id]) begin
          mismatches++;
          report($sformatf("node %0h in memory differs from the reference after the flush", id));
        end
      end
      return mismatches;
    endfunction
  endclass

endpackage
