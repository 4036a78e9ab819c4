// Eviction guard of the node cache. A fill that wakes requesters takes a
// guard entry with the woken mask, and its line is held out of the victim
// choice until each of them has issued a request again or the entry times
// out. Installs that find every entry busy get only the young window.
module fx_nodecache_guard
  import fx_pkg::*;
#(
    parameter int unsigned NumGuards = 8,
    parameter int unsigned GuardCycles = 256,
    localparam int unsigned NumLines = CacheSets * CacheWays,
    localparam int unsigned LineIdxWidth = $clog2(NumLines),
    localparam int unsigned TimerWidth = $clog2(GuardCycles + 1)
) (
    input logic clk,
    input logic rst_n,

    // Install of a last fill word, and a cycle later whether it woke anyone
    input logic                     install_s1,
    input logic [ LineIdxWidth-1:0] install_line_s1,
    input logic                     install_woken,
    input logic [NumRequesters-1:0] install_waiters,

    // Node request accepted on any port
    input logic                      request_s0,
    input logic [RequesterWidth-1:0] request_requester_s0,

    // Line dropped by an invalidation
    input logic                    drop_s1,
    input logic [LineIdxWidth-1:0] drop_line_s1,

    // Held ways of the set in the tag compare stage
    input  logic [CacheSets-1:0] read_select,
    output logic [CacheWays-1:0] read_held
);

  typedef struct packed {
    logic [LineIdxWidth-1:0] line;
    logic [NumRequesters-1:0] waiters;
    logic [TimerWidth-1:0] timer;
  } guard_t;

  logic install_q;
  logic [LineIdxWidth-1:0] install_line_q;
  logic drop_q;
  logic [LineIdxWidth-1:0] drop_line_q;
  logic [NumRequesters-1:0] request_mask;
  logic [NumGuards-1:0] valid_q;
  guard_t guard_q[NumGuards];
  logic [NumGuards-1:0] retire;
  logic [NumGuards-1:0] claim;
  logic [NumGuards-1:0] claim_q;
  logic [LineIdxWidth-1:0] claim_line_q;
  logic [NumRequesters-1:0] claim_waiters_q;
  logic [CacheWays-1:0] held_q[CacheSets];

  // Events registered off the tag compare stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      install_q <= install_s1;
      drop_q <= drop_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (install_s1) begin
      install_line_q <= install_line_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_s1) begin
      drop_line_q <= drop_line_s1;
    end
  end

  assign request_mask = request_s0 ? (NumRequesters'(1) << request_requester_s0) : '0;

  // First free entry takes the install. The claim is registered before it
  // writes the entry and the held bit, to keep the wake decision off the
  // 512 held bits; the young window covers the line meanwhile.
  always_comb begin
    claim = '0;
    for (int guard = NumGuards - 1; guard >= 0; guard--) begin
      if (!valid_q[guard] && !claim_q[guard]) begin
        claim = NumGuards'(1) << guard;
      end
    end
    claim = (install_q && install_woken) ? claim : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_q <= '0;
    end else begin
      claim_q <= claim;
    end
  end

  always_ff @(posedge clk) begin
    if (install_q) begin
      claim_line_q <= install_line_q;
      claim_waiters_q <= install_waiters;
    end
  end

  // Guard entries
  for (genvar guard = 0; guard < NumGuards; guard++) begin : g_guard
    assign retire[guard] = valid_q[guard] && ((guard_q[guard].waiters == '0) ||
        (guard_q[guard].timer == '0) || (drop_q && (guard_q[guard].line == drop_line_q)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[guard] <= 1'b0;
      end else if (claim_q[guard] || retire[guard]) begin
        valid_q[guard] <= claim_q[guard];
      end
    end

    always_ff @(posedge clk) begin
      if (claim_q[guard]) begin
        guard_q[guard].line <= claim_line_q;
        guard_q[guard].waiters <= claim_waiters_q;
        guard_q[guard].timer <= TimerWidth'(GuardCycles);
      end else if (valid_q[guard]) begin
        guard_q[guard].waiters <= guard_q[guard].waiters & ~request_mask;
        guard_q[guard].timer   <= guard_q[guard].timer - 1'b1;
      end
    end
  end

  // Held bit of every line, cleared with its entry
  for (genvar set = 0; set < CacheSets; set++) begin : g_set
    for (genvar way = 0; way < CacheWays; way++) begin : g_way
      localparam logic [LineIdxWidth-1:0] Line = LineIdxWidth'(set * CacheWays + way);
      logic take;
      logic release_line;

      assign take = (claim_q != '0) && (claim_line_q == Line);
      always_comb begin
        release_line = 1'b0;
        for (int guard = 0; guard < NumGuards; guard++) begin
          release_line = release_line || (retire[guard] && (guard_q[guard].line == Line));
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q[set][way] <= 1'b0;
        end else if (take || release_line) begin
          held_q[set][way] <= take;
        end
      end
    end
  end

  // Set read through the one-hot select
  always_comb begin
    read_held = '0;
    for (int set = 0; set < CacheSets; set++) begin
      if (read_select[set]) begin
        read_held = read_held | held_q[set];
      end
    end
  end

endmodule
