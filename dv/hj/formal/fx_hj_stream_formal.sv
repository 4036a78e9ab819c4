// Formal harness of the stream unit: each pass reads exactly its beats and
// hands on each of its tuples once, in input order
module fx_hj_stream_formal
  import fx_hj_pkg::*;
#(
    parameter int unsigned FifoDepth  = 32,
    parameter int unsigned MaxCount   = 5,
    parameter int unsigned ReadyBound = 4,
    parameter int unsigned KeyBits    = 8
) (
    input logic                   clk,
    input logic                   abort,
    input logic                   cmd_valid,
    input logic [HjAddrWidth-1:0] cmd_base,
    input logic [            3:0] cmd_count,
    input logic                   ar_ready,
    input logic                   beat_valid,
    input logic                   beat_error,
    input logic                   hash_ready
);

  localparam int unsigned BeatLsb = $clog2(HjDataWidth / 8);
  localparam int unsigned TupleLsb = BeatLsb - 1;
  localparam int unsigned BeatAddrWidth = HjAddrWidth - BeatLsb;
  localparam int unsigned TupleAddrWidth = HjAddrWidth - TupleLsb;
  localparam int unsigned PageLsb = 12;
  localparam int unsigned CountWidth = 6;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  hj_stream_cmd_t cmd;
  logic cmd_ready;
  logic idle;
  logic error_pulse;
  logic ar_valid;
  hj_read_addr_t ar;
  hj_read_beat_t beat;
  logic tuple_valid;
  hj_tuple_t tuple;
  logic tuple_last;

  assign cmd.base  = {cmd_base[HjAddrWidth-1:TupleLsb], TupleLsb'(0)};
  assign cmd.count = HjCountWidth'(cmd_count);

  fx_hj_stream #(
      .FifoDepth(FifoDepth)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fe_unit_abort        (abort),
      .fe_stream_cmd_valid  (cmd_valid),
      .fe_stream_cmd        (cmd),
      .stream_fe_cmd_ready  (cmd_ready),
      .stream_fe_idle       (idle),
      .stream_fe_error      (error_pulse),
      .stream_mem_ar_valid  (ar_valid),
      .stream_mem_ar        (ar),
      .mem_stream_ar_ready  (ar_ready),
      .mem_stream_beat_valid(beat_valid),
      .mem_stream_beat      (beat),
      .stream_hash_valid    (tuple_valid),
      .stream_hash_tuple    (tuple),
      .stream_hash_last     (tuple_last),
      .hash_stream_ready    (hash_ready)
  );

  // Pass as the harness sees it
  logic pass_q;
  logic [TupleAddrWidth-1:0] first_tuple_q;
  logic [CountWidth-1:0] count_q;
  logic [BeatAddrWidth-1:0] first_beat_q;
  logic [CountWidth-1:0] beats_q;
  logic [CountWidth-1:0] issued_q;
  logic [CountWidth-1:0] returned_q;
  logic [CountWidth-1:0] taken_q;
  logic aborted_q;
  logic error_seen_q;
  logic error_owed_q;
  logic [CountWidth-1:0] error_beat_q;
  logic [1:0] pulses_q;
  logic [7:0] ready_wait_q;
  logic error_fresh_q;
  logic aborted_before_q;
  logic cmd_wait_q;
  hj_stream_cmd_t cmd_held_q;

  logic cmd_take;
  logic ar_take;
  logic tuple_take;
  logic [HjAddrWidth-1:0] cmd_end;
  logic [BeatAddrWidth-1:0] cmd_first_beat;
  logic [BeatAddrWidth-1:0] cmd_last_beat;
  logic [CountWidth-1:0] cmd_beats;
  logic [BeatAddrWidth-1:0] beat_addr;
  logic [TupleAddrWidth-1:0] beat_tuple;
  logic [TupleAddrWidth-1:0] tuple_addr;
  logic [CountWidth-1:0] tuple_beat;
  logic clean;
  logic all_returned;

  assign cmd_take = cmd_valid && cmd_ready;
  assign ar_take = ar_valid && ar_ready;
  assign tuple_take = tuple_valid && hash_ready && !abort;

  // Beats from the byte range, not from the unit's rule
  assign cmd_end = cmd.base + HjAddrWidth'(16 * cmd_count) - 1'b1;
  assign cmd_first_beat = cmd.base[HjAddrWidth-1:BeatLsb];
  assign cmd_last_beat = cmd_end[HjAddrWidth-1:BeatLsb];
  assign cmd_beats = (cmd_count == 0) ? '0 : CountWidth'(cmd_last_beat - cmd_first_beat) + 1'b1;

  // Memory image: the tuple at byte address a has the low bits of a / 16 as
  // its key and their inverse as its payload
  assign beat_addr = first_beat_q + BeatAddrWidth'(returned_q);
  assign beat_tuple = {beat_addr, 1'b0};
  assign beat.data = {
    HjPayloadWidth'(KeyBits'(~(beat_tuple + 1'b1))),
    HjKeyWidth'(KeyBits'(beat_tuple + 1'b1)),
    HjPayloadWidth'(KeyBits'(~beat_tuple)),
    HjKeyWidth'(KeyBits'(beat_tuple))
  };
  assign beat.error = beat_error;
  assign beat.last = 1'b0;

  assign tuple_addr = first_tuple_q + TupleAddrWidth'(taken_q);
  assign tuple_beat = CountWidth'(tuple_addr[TupleAddrWidth-1:1] - first_beat_q);
  assign clean = pass_q && !aborted_q && !error_seen_q;
  assign all_returned = clean && (returned_q == beats_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_q <= 1'b0;
      first_tuple_q <= '0;
      count_q <= '0;
      first_beat_q <= '0;
      beats_q <= '0;
      issued_q <= '0;
      returned_q <= '0;
      taken_q <= '0;
      aborted_q <= 1'b0;
      error_seen_q <= 1'b0;
      error_owed_q <= 1'b0;
      error_beat_q <= '0;
      pulses_q <= '0;
      ready_wait_q <= '0;
      error_fresh_q <= 1'b0;
      aborted_before_q <= 1'b0;
      cmd_wait_q <= 1'b0;
      cmd_held_q <= '0;
    end else begin
      cmd_wait_q <= cmd_valid && !cmd_ready;
      cmd_held_q <= cmd;
      error_fresh_q <= 1'b0;
      if (abort && pass_q) begin
        aborted_before_q <= 1'b1;
      end
      if (cmd_take) begin
        pass_q <= 1'b1;
        first_tuple_q <= cmd.base[HjAddrWidth-1:TupleLsb];
        count_q <= CountWidth'(cmd_count);
        first_beat_q <= cmd_first_beat;
        beats_q <= cmd_beats;
        issued_q <= '0;
        returned_q <= '0;
        taken_q <= '0;
        aborted_q <= 1'b0;
        error_seen_q <= 1'b0;
        error_owed_q <= 1'b0;
        pulses_q <= '0;
        ready_wait_q <= '0;
      end else begin
        if (ar_take) begin
          issued_q <= issued_q + CountWidth'(ar.len) + 1'b1;
        end
        if (beat_valid) begin
          returned_q <= returned_q + 1'b1;
        end
        // An abort in the cycle after the error beat drops it unreported
        if (beat_valid && beat_error && !error_seen_q) begin
          error_seen_q  <= 1'b1;
          error_beat_q  <= returned_q;
          error_owed_q  <= !aborted_q && !abort;
          error_fresh_q <= 1'b1;
        end
        if (error_fresh_q && abort) begin
          error_owed_q <= 1'b0;
        end
        if (tuple_take) begin
          taken_q <= taken_q + 1'b1;
        end
        if (abort) begin
          aborted_q <= 1'b1;
        end
        if (error_pulse) begin
          pulses_q <= pulses_q + 1'b1;
        end
        if (tuple_take) begin
          ready_wait_q <= '0;
        end else if (all_returned && !idle && hash_ready) begin
          ready_wait_q <= ready_wait_q + 1'b1;
        end
      end
    end
  end

  // Memory and front end rules
  always_comb begin
    if (rst_n) begin
      assume (cmd_count <= MaxCount);
      assume (cmd_base[HjAddrWidth-1:PageLsb+1] == '0);
      assume (!beat_valid || (returned_q < issued_q));
    end
  end

  always_comb begin
    if (rst_n && cmd_wait_q) begin
      assume (cmd_valid && (cmd == cmd_held_q));
    end
  end

  // Reads: exactly the pass's beats, in order, each once
  always_comb begin
    if (rst_n && ar_valid) begin
      assert (pass_q);
      assert (ar.addr == {first_beat_q + BeatAddrWidth'(issued_q), BeatLsb'(0)});
      assert (ar.len < HjLenWidth'(HjBurstBeats));
      assert (issued_q + CountWidth'(ar.len) + 1'b1 <= beats_q);
    end
  end

  // Tuples: the pass's tuples in input order, none twice, none from a
  // failed beat or after an abort
  always_comb begin
    if (rst_n && tuple_valid && !abort) begin
      assert (pass_q && !aborted_q);
      assert (taken_q < count_q);
      assert (tuple.key == HjKeyWidth'(KeyBits'(tuple_addr)));
      assert (tuple.payload == HjPayloadWidth'(KeyBits'(~tuple_addr)));
      assert (tuple_last == (taken_q == count_q - 1'b1));
      assert (!error_seen_q || (tuple_beat < error_beat_q));
    end
  end

  // A clean pass ends with every beat read and every tuple handed on, and
  // an error pulse only for a pass that met an error beat before any abort
  always_comb begin
    if (rst_n && pass_q && idle) begin
      assert (!clean || ((issued_q == beats_q) && (taken_q == count_q)));
      assert ({1'b0, pulses_q} + 3'(error_pulse) == 3'(error_owed_q));
    end
    if (rst_n) begin
      assert (pulses_q <= 2'd1);
    end
  end

  // Progress: once every beat of a clean pass is back, the next tuple or
  // the end of the pass comes within a bound of cycles in which the hash
  // unit is ready
  always_comb begin
    if (rst_n) begin
      assert (ready_wait_q <= 8'(ReadyBound));
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (pass_q && idle && clean && (count_q == MaxCount));
      cover (pass_q && idle && clean && (count_q == 3) && first_tuple_q[0]);
      cover (pass_q && idle && clean && (count_q > 1) && (first_beat_q[6:0] == '1));
      cover (pass_q && idle && error_seen_q && (taken_q != 0));
      cover (pass_q && idle && clean && (count_q != 0) && aborted_before_q);
    end
  end

endmodule
