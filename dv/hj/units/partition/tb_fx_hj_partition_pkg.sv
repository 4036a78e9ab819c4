// Jobs and reference model of the partition unit testbench
package tb_fx_hj_partition_pkg;
  import fx_hj_pkg::*;

  localparam int unsigned EntryBytes = 8;

  // One PARTITION job as the unit sees it
  class part_job;
    string                         name;
    int unsigned                   bits;
    logic        [HjAddrWidth-1:0] output_base;
    logic        [HjAddrWidth-1:0] table_base;
    hj_tuple_t                     tuples         [$];
    int unsigned                   first_pass     [$];
    int unsigned                   second_pass    [$];
    // Per-mille chances of an input gap and of output ready
    int unsigned                   gap_permille;
    int unsigned                   ready_permille;

    function new(string name, int unsigned bits);
      this.name = name;
      this.bits = bits;
      output_base = {$urandom_range(1, 1023), 26'h0} |
          HjAddrWidth'({$urandom_range(0, 4095), 6'h0});
      table_base = {$urandom_range(1024, 2047), 26'h0} |
          HjAddrWidth'({$urandom_range(0, 4095), 6'h0});
      gap_permille = $urandom_range(0, 400);
      ready_permille = $urandom_range(300, 1000);
    endfunction

    function int unsigned partitions();
      return 1 << bits;
    endfunction

    // Add a tuple of partition p to both passes
    function void add(int unsigned partition);
      hj_tuple_t tuple;
      tuple.key = {$urandom, $urandom};
      tuple.payload = {$urandom, $urandom};
      tuples.push_back(tuple);
      first_pass.push_back(partition);
      second_pass.push_back(partition);
    endfunction

    // Uniform partitions, or runs of one partition to exercise the forwarding
    function void add_random(int unsigned count, int unsigned run_max);
      int unsigned partition = 0;
      int unsigned run = 0;
      for (int unsigned i = 0; i < count; i++) begin
        if (run == 0) begin
          partition = $urandom_range(0, partitions() - 1);
          run = $urandom_range(1, run_max);
        end
        add(partition);
        run--;
      end
    endfunction
  endclass

  // Partition as a stable scatter, and the lines that the unit must send for it
  class part_model;
    hj_line_t        table_lines [ $];
    hj_line_t        output_lines[ $];
    int unsigned     placed;
    bit              mismatch;
    longint unsigned counts      [];
    longint unsigned starts      [];

    function void predict(part_job job);
      int unsigned n = job.partitions();
      int unsigned table_bytes = EntryBytes * n;
      longint unsigned sum = 0;
      longint unsigned filled[];
      hj_line_t open_line[];
      counts = new[n];
      starts = new[n];
      filled = new[n];
      open_line = new[n];
      foreach (open_line[p]) open_line[p] = '0;
      table_lines.delete();
      output_lines.delete();
      placed   = 0;
      mismatch = 0;

      foreach (job.first_pass[i]) counts[job.first_pass[i]]++;
      for (int unsigned p = 0; p < n; p++) begin
        starts[p] = sum;
        sum += counts[p];
      end

      // Table: start then count per partition, little-endian, from table_base
      for (int unsigned offset = 0; offset < table_bytes; offset += HjLineBytes) begin
        hj_line_t line = '0;
        line.addr = job.table_base + offset;
        for (int unsigned slot = 0; slot < HjLineBytes / EntryBytes; slot++) begin
          int unsigned p = (offset / EntryBytes) + slot;
          if (p < n) begin
            line.data[slot*64+:32] = starts[p][31:0];
            line.data[slot*64+32+:32] = counts[p][31:0];
            line.strobe[slot*8+:8] = '1;
          end
        end
        table_lines.push_back(line);
      end

      // Second pass: each tuple at its partition's next place
      foreach (job.second_pass[i]) begin
        int unsigned p = job.second_pass[i];
        longint unsigned position;
        int unsigned place;
        if (filled[p] == counts[p]) begin
          mismatch = 1;
          continue;
        end
        position = starts[p] + filled[p];
        place = position % HjTuplesPerLine;
        filled[p]++;
        placed++;
        open_line[p].addr = job.output_base + HjLineBytes * (position / HjTuplesPerLine);
        open_line[p].data[place*HjTupleBits+:HjTupleBits] = job.tuples[i];
        open_line[p].strobe[place*HjTupleBytes+:HjTupleBytes] = '1;
        if ((place == HjTuplesPerLine - 1) || (filled[p] == counts[p])) begin
          output_lines.push_back(open_line[p]);
          open_line[p] = '0;
        end
      end
    endfunction
  endclass

endpackage
