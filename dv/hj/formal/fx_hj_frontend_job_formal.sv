// Formal harness of the front end's job sequencing: one job at a time, in
// the order the descriptors are taken, each with one completion
module fx_hj_frontend_job_formal
  import fx_hj_pkg::*;
#(
    parameter int unsigned DoneBound = 4
) (
    input logic                                clk,
    input logic                                desc_valid,
    input hj_desc_t                            desc,
    input logic                                stream_cmd_ready,
    input logic                                stream_idle,
    input logic                                stream_error,
    input logic                                hash_idle,
    input logic                                part_pass_done,
    input hj_part_result_t                     part_result,
    input logic                                part_idle,
    input logic                                table_done,
    input hj_table_result_t                    table_result,
    input logic                                table_valid,
    input logic                                table_idle,
    input logic                                out_idle,
    input logic                                out_error,
    input logic             [HjCountWidth-1:0] out_bytes,
    input logic                                cpl_done
);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic desc_take;
  hj_job_t job;
  logic job_start;
  logic abort;
  logic table_invalidate;
  logic table_commit;
  logic stream_cmd_valid;
  hj_stream_cmd_t stream_cmd;
  logic cpl_issue;
  hj_cpl_t cpl;
  logic job_active;
  logic entry_held;

  fx_hj_frontend_job u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .fetch_desc_valid   (desc_valid),
      .fetch_desc         (desc),
      .job_desc_take      (desc_take),
      .fe_unit_job        (job),
      .fe_unit_job_start  (job_start),
      .fe_unit_abort      (abort),
      .fe_table_invalidate(table_invalidate),
      .fe_table_commit    (table_commit),
      .fe_stream_cmd_valid(stream_cmd_valid),
      .fe_stream_cmd      (stream_cmd),
      .stream_fe_cmd_ready(stream_cmd_ready),
      .stream_fe_idle     (stream_idle),
      .stream_fe_error    (stream_error),
      .hash_fe_idle       (hash_idle),
      .part_fe_pass_done  (part_pass_done),
      .part_fe_result     (part_result),
      .part_fe_idle       (part_idle),
      .table_fe_done      (table_done),
      .table_fe_result    (table_result),
      .table_fe_valid     (table_valid),
      .table_fe_idle      (table_idle),
      .out_fe_idle        (out_idle),
      .out_fe_error       (out_error),
      .out_fe_bytes       (out_bytes),
      .job_cpl_issue      (cpl_issue),
      .job_cpl            (cpl),
      .cpl_job_done       (cpl_done),
      .job_active         (job_active),
      .job_entry_held     (entry_held)
  );

  // Descriptors and completions as the harness sees them
  logic taken_q;
  logic accepted_q;
  logic partition_q;
  logic [31:0] tag_q;
  logic [7:0] opcode_q;
  logic [HjAddrWidth-1:0] base_q;
  logic [HjCountWidth-1:0] count_q;
  logic issued_q;
  logic owed_q;
  logic [1:0] starts_q;
  logic [1:0] commands_q;
  logic [1:0] passes_done_q;
  logic table_done_q;
  logic aborted_q;
  logic [3:0] done_wait_q;
  logic desc_wait_q;
  hj_desc_t desc_held_q;
  logic all_idle;
  logic accept;
  logic reports_in;

  assign all_idle = stream_idle && hash_idle && part_idle && table_idle && out_idle;

  // The harness's own decode of acceptance, from the specification's rules
  function automatic logic address_ok(logic [63:0] address, int unsigned align);
    return ((address & 64'(align - 1)) == '0) && (address[63:HjAddrWidth] == '0);
  endfunction

  always_comb begin
    logic [1:0] join_kind;
    join_kind = desc.flags[2:1];
    accept = 1'b0;
    case (desc.opcode)
      8'd1:
      accept = address_ok(desc.input_base, 16) && address_ok(desc.output_base, 64) &&
          address_ok(desc.table_base, 64) && (desc.bits >= 8'd1) && (desc.bits <= 8'd8) &&
          (9'(desc.shift) + 9'(desc.bits) <= 9'd64);
      8'd2: accept = address_ok(desc.input_base, 16) && (desc.count <= 32'd8192);
      8'd3:
      accept = address_ok(desc.input_base, 16) && address_ok(desc.output_base, 64) &&
          (join_kind != 2'd3) && (desc.capacity >= ((join_kind == 2'd0) ? 32'd32 : 32'd16)) &&
          table_valid;
      default: accept = 1'b0;
    endcase
  end

  assign reports_in = partition_q ? (passes_done_q == 2'd2) : table_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      accepted_q <= 1'b0;
      partition_q <= 1'b0;
      tag_q <= '0;
      opcode_q <= '0;
      base_q <= '0;
      count_q <= '0;
      issued_q <= 1'b0;
      owed_q <= 1'b0;
      starts_q <= '0;
      commands_q <= '0;
      passes_done_q <= '0;
      table_done_q <= 1'b0;
      aborted_q <= 1'b0;
      done_wait_q <= '0;
      desc_wait_q <= 1'b0;
      desc_held_q <= '0;
    end else begin
      desc_wait_q <= desc_valid && !desc_take;
      desc_held_q <= desc;
      if (desc_take) begin
        taken_q <= 1'b1;
        accepted_q <= accept;
        partition_q <= (desc.opcode == 8'd1);
        tag_q <= desc.user_tag;
        opcode_q <= desc.opcode;
        base_q <= desc.input_base[HjAddrWidth-1:0];
        count_q <= desc.count;
        issued_q <= 1'b0;
        starts_q <= '0;
        commands_q <= '0;
        passes_done_q <= '0;
        table_done_q <= 1'b0;
        aborted_q <= 1'b0;
        done_wait_q <= '0;
      end else begin
        if (job_start) begin
          starts_q <= starts_q + 1'b1;
        end
        if (stream_cmd_valid && stream_cmd_ready) begin
          commands_q <= commands_q + 1'b1;
        end
        if (part_pass_done) begin
          passes_done_q <= passes_done_q + 1'b1;
        end
        if (table_done) begin
          table_done_q <= 1'b1;
        end
        if (abort) begin
          aborted_q <= 1'b1;
        end
        if (cpl_issue) begin
          issued_q <= 1'b1;
        end
        if (accepted_q && !issued_q && !cpl_issue && reports_in && all_idle && !stream_cmd_valid) begin
          done_wait_q <= done_wait_q + 1'b1;
        end else begin
          done_wait_q <= '0;
        end
      end
      if (cpl_issue) begin
        owed_q <= 1'b1;
      end else if (cpl_done) begin
        owed_q <= 1'b0;
      end
    end
  end

  // Fetch buffer, units and completion logic
  always_comb begin
    if (rst_n) begin
      if (desc_wait_q) begin
        assume (desc_valid && (desc == desc_held_q));
      end
      assume (!cpl_done || (owed_q && !cpl_issue));
      assume (!part_pass_done || (accepted_q && partition_q && !desc_take &&
                                  ((passes_done_q < commands_q) ||
                                   ((passes_done_q == 2'd1) && (count_q == '0)))));
      assume (!table_done || (accepted_q && !partition_q && !table_done_q && !desc_take &&
                              (commands_q != 0)));
      assume (!stream_cmd_ready || (stream_idle && !abort));
    end
  end

  // A descriptor is taken only once the last completion is written, and
  // each taken descriptor gets exactly one completion, with its own tag and
  // opcode, before the next is taken
  always_comb begin
    if (rst_n) begin
      if (desc_take) begin
        assert (!taken_q || issued_q);
        assert (!owed_q);
        assert (all_idle);
      end
      if (cpl_issue) begin
        assert (taken_q && !issued_q);
        assert (cpl.user_tag == tag_q);
        assert (cpl.opcode == opcode_q);
      end
    end
  end

  // A rejected descriptor starts nothing and completes at once, and an
  // accepted one starts the units once
  always_comb begin
    if (rst_n && taken_q && !desc_take) begin
      assert (accepted_q || (starts_q == '0));
      assert (accepted_q || !stream_cmd_valid);
      assert (starts_q <= 2'd1);
      if (cpl_issue && !accepted_q) begin
        assert (cpl.status == HJ_STATUS_INVALID || cpl.status == HJ_STATUS_TABLE_FULL ||
                cpl.status == HJ_STATUS_NO_TABLE);
      end
      if (cpl_issue && accepted_q) begin
        assert (starts_q == 2'd1);
        assert (all_idle && !stream_cmd_valid);
      end
    end
  end

  // One stream command per pass, with the job's input, and the second only
  // once the first pass is done and the output unit is idle
  always_comb begin
    if (rst_n && taken_q && stream_cmd_valid) begin
      assert (accepted_q && !issued_q);
      assert (stream_cmd.base == base_q);
      assert (stream_cmd.count == count_q);
      assert (commands_q < (partition_q ? 2'd2 : 2'd1));
      assert ((commands_q == 0) || (passes_done_q != 2'd0));
    end
    if (rst_n && taken_q && cpl_issue && accepted_q && !aborted_q && !abort) begin
      assert (commands_q == (partition_q ? 2'd2 : 2'd1));
      assert (reports_in);
    end
  end

  // Progress: once the units have reported and are idle, the completion is
  // issued within a bound
  always_comb begin
    if (rst_n) begin
      assert (done_wait_q <= 4'(DoneBound));
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (cpl_issue && accepted_q && partition_q && !aborted_q);
      cover (cpl_issue && accepted_q && !partition_q && aborted_q);
      cover (desc_take && taken_q && accepted_q);
      cover (cpl_issue && !accepted_q);
    end
  end

endmodule
