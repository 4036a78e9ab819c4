// Job order checks of the front end, against the checker's own record of
// descriptors taken and completions issued
module fx_hj_frontend_job_checker
  import fx_hj_pkg::*;
#(
    parameter int unsigned DoneBound = 4
) (
    input logic           clk,
    input logic           rst_n,
    input logic           fetch_desc_valid,
    input hj_desc_t       fetch_desc,
    input logic           job_desc_take,
    input logic           fe_unit_job_start,
    input logic           fe_unit_abort,
    input logic           fe_stream_cmd_valid,
    input hj_stream_cmd_t fe_stream_cmd,
    input logic           stream_fe_cmd_ready,
    input logic           stream_fe_idle,
    input logic           hash_fe_idle,
    input logic           part_fe_pass_done,
    input logic           part_fe_idle,
    input logic           table_fe_done,
    input logic           table_fe_valid,
    input logic           table_fe_idle,
    input logic           out_fe_idle,
    input logic           job_cpl_issue,
    input hj_cpl_t        job_cpl,
    input logic           cpl_job_done
);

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
  logic all_idle;
  logic accept;
  logic reports_in;

  assign all_idle = stream_fe_idle && hash_fe_idle && part_fe_idle && table_fe_idle && out_fe_idle;
  assign reports_in = partition_q ? (passes_done_q == 2'd2) : table_done_q;

  // Acceptance by the specification's decode rules
  function automatic logic address_ok(logic [63:0] address, int unsigned align);
    return ((address & 64'(align - 1)) == '0) && (address[63:HjAddrWidth] == '0);
  endfunction

  always_comb begin
    logic [1:0] join_kind;
    join_kind = fetch_desc.flags[2:1];
    case (fetch_desc.opcode)
      8'd1:
      accept = address_ok(fetch_desc.input_base, 16) && address_ok(fetch_desc.output_base, 64) &&
          address_ok(fetch_desc.table_base, 64) && (fetch_desc.bits >= 8'd1) &&
          (fetch_desc.bits <= 8'd8) && (9'(fetch_desc.shift) + 9'(fetch_desc.bits) <= 9'd64);
      8'd2: accept = address_ok(fetch_desc.input_base, 16) && (fetch_desc.count <= 32'd8192);
      8'd3:
      accept = address_ok(fetch_desc.input_base, 16) && address_ok(fetch_desc.output_base, 64) &&
          (join_kind != 2'd3) && (fetch_desc.capacity >= ((join_kind == 2'd0) ? 32'd32 : 32'd16)) &&
          table_fe_valid;
      default: accept = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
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
    end else begin
      if (job_desc_take) begin
        taken_q <= 1'b1;
        accepted_q <= accept;
        partition_q <= (fetch_desc.opcode == 8'd1);
        tag_q <= fetch_desc.user_tag;
        opcode_q <= fetch_desc.opcode;
        base_q <= fetch_desc.input_base[HjAddrWidth-1:0];
        count_q <= fetch_desc.count;
        issued_q <= 1'b0;
        starts_q <= '0;
        commands_q <= '0;
        passes_done_q <= '0;
        table_done_q <= 1'b0;
        aborted_q <= 1'b0;
        done_wait_q <= '0;
      end else begin
        if (fe_unit_job_start && (starts_q != 2'd3)) begin
          starts_q <= starts_q + 1'b1;
        end
        if (fe_stream_cmd_valid && stream_fe_cmd_ready && (commands_q != 2'd3)) begin
          commands_q <= commands_q + 1'b1;
        end
        if (part_fe_pass_done && (passes_done_q != 2'd3)) begin
          passes_done_q <= passes_done_q + 1'b1;
        end
        if (table_fe_done) begin
          table_done_q <= 1'b1;
        end
        if (fe_unit_abort) begin
          aborted_q <= 1'b1;
        end
        if (job_cpl_issue) begin
          issued_q <= 1'b1;
        end
        if (accepted_q && !issued_q && !job_cpl_issue && reports_in && all_idle &&
            !fe_stream_cmd_valid) begin
          done_wait_q <= (done_wait_q == '1) ? done_wait_q : done_wait_q + 1'b1;
        end else begin
          done_wait_q <= '0;
        end
      end
      if (job_cpl_issue) begin
        owed_q <= 1'b1;
      end else if (cpl_job_done) begin
        owed_q <= 1'b0;
      end
    end
  end

  // One job at a time: a descriptor is taken only once the last completion
  // has its response, and with every unit idle
  assert_take_after_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_desc_take |-> (!taken_q || issued_q) && !owed_q && all_idle);

  // Each taken descriptor gets exactly one completion, with its tag and opcode
  assert_completion_of_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_cpl_issue |-> taken_q && !issued_q && (job_cpl.user_tag == tag_q) &&
      (job_cpl.opcode == opcode_q));

  // An accepted job starts the units once, and a rejected one never
  assert_start_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_q && !job_desc_take |-> (starts_q <= (accepted_q ? 2'd1 : 2'd0)));
  assert_started_before_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_cpl_issue && accepted_q |-> (starts_q == 2'd1) && all_idle && !fe_stream_cmd_valid);
  assert_rejected_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_cpl_issue && !accepted_q |-> (job_cpl.status == HJ_STATUS_INVALID) ||
      (job_cpl.status == HJ_STATUS_TABLE_FULL) || (job_cpl.status == HJ_STATUS_NO_TABLE));

  // One stream command per pass, with the job's input, the second only after
  // the first pass, and all of them unless the job was aborted
  assert_command_of_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_stream_cmd_valid && taken_q |-> accepted_q && !issued_q && (fe_stream_cmd.base == base_q) &&
      (fe_stream_cmd.count == count_q) && (commands_q < (partition_q ? 2'd2 : 2'd1)) &&
      ((commands_q == 0) || (passes_done_q != 2'd0)));
  assert_every_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_cpl_issue && accepted_q && !aborted_q && !fe_unit_abort |->
      (commands_q == (partition_q ? 2'd2 : 2'd1)) && reports_in);

  // Progress: once the units have reported and are idle, the completion is
  // issued within a bound
  assert_completion_bound :
  assert property (@(posedge clk) disable iff (!rst_n) done_wait_q <= 4'(DoneBound));

endmodule

bind fx_hj_frontend_job fx_hj_frontend_job_checker u_job_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .fetch_desc_valid   (fetch_desc_valid),
    .fetch_desc         (fetch_desc),
    .job_desc_take      (job_desc_take),
    .fe_unit_job_start  (fe_unit_job_start),
    .fe_unit_abort      (fe_unit_abort),
    .fe_stream_cmd_valid(fe_stream_cmd_valid),
    .fe_stream_cmd      (fe_stream_cmd),
    .stream_fe_cmd_ready(stream_fe_cmd_ready),
    .stream_fe_idle     (stream_fe_idle),
    .hash_fe_idle       (hash_fe_idle),
    .part_fe_pass_done  (part_fe_pass_done),
    .part_fe_idle       (part_fe_idle),
    .table_fe_done      (table_fe_done),
    .table_fe_valid     (table_fe_valid),
    .table_fe_idle      (table_fe_idle),
    .out_fe_idle        (out_fe_idle),
    .job_cpl_issue      (job_cpl_issue),
    .job_cpl            (job_cpl),
    .cpl_job_done       (cpl_job_done)
);
