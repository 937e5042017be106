// Performance counters of the register port.
// The 64-bit counters add into a 32-bit low half and carry into the high half one cycle later,
// so no adder is wider than 32 bits. A read of a low half returns it and captures the matching
// high half, carry included, for the next read of the high half.

`include "fn_assert.svh"

module fn_regs_perf
  import fn_pkg::*;
  import fn_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         count_i,
    input logic         clear_i,
    input perf_events_t events_i,

    input  logic             read_i,
    input  reg_addr_t        addr_i,
    output logic             hit_o,
    output logic      [31:0] rdata_o,

    output logic [NumCtx-1:0][15:0] squash_faults_o
);

  localparam int unsigned NumWide = 4;
  localparam int unsigned NumNarrow = 4;

  typedef enum int unsigned {
    WideCycles  = 0,
    WideMacBusy = 1,
    WideWeights = 2,
    WideCbReads = 3
  } wide_e;

  logic [NumWide-1:0][31:0] low_q;
  logic [NumWide-1:0][31:0] high_q;
  logic [NumWide-1:0] carry_q;
  logic [NumWide-1:0][31:0] snapshot_q;
  logic [NumWide-1:0][31:0] increment;
  logic [NumNarrow-1:0][31:0] narrow_q;
  logic [NumNarrow-1:0][31:0] narrow_increment;
  logic [15:0] last_restart_q;

  // Increments
  always_comb begin
    increment[WideCycles] = 32'd1;
    increment[WideMacBusy] = 32'(events_i.mac_busy);
    increment[WideWeights] = 32'(events_i.weights);
    increment[WideCbReads] = 32'(events_i.cb_read);
    narrow_increment[0] = 32'(events_i.accepted);
    narrow_increment[1] = 32'(events_i.rejected);
    narrow_increment[2] = 32'(events_i.squash);
    narrow_increment[3] = 32'(events_i.step);
  end

  // Counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q <= '0;
      high_q <= '0;
      carry_q <= '0;
      narrow_q <= '0;
      last_restart_q <= '0;
    end else if (clear_i) begin
      low_q <= '0;
      high_q <= '0;
      carry_q <= '0;
      narrow_q <= '0;
      last_restart_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NumWide; index++) begin
        high_q[index] <= high_q[index] + 32'(carry_q[index]);
        if (count_i) begin
          {carry_q[index], low_q[index]} <= {1'b0, low_q[index]} + {1'b0, increment[index]};
        end else begin
          carry_q[index] <= 1'b0;
        end
      end
      if (count_i) begin
        for (int unsigned index = 0; index < NumNarrow; index++) begin
          narrow_q[index] <= narrow_q[index] + narrow_increment[index];
        end
      end
      if (events_i.restart_valid) begin
        last_restart_q <= events_i.restart_cycles;
      end
    end
  end

  // Dropped faults of each context count whether or not a run is active or frozen, and saturate
  logic [NumCtx-1:0][15:0] squash_faults_q;
  logic [NumCtx-1:0][16:0] squash_faults_sum;

  always_comb begin
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      squash_faults_sum[ctx] = 17'(squash_faults_q[ctx]) + 17'(events_i.squash_faults[ctx]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_faults_q <= '0;
    end else if (clear_i) begin
      squash_faults_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        squash_faults_q[ctx] <= squash_faults_sum[ctx][16] ? 16'hFFFF : squash_faults_sum[ctx][15:0];
      end
    end
  end

  assign squash_faults_o = squash_faults_q;

  // Read side
  logic [$clog2(NumWide)-1:0] wide_index;
  logic wide_low;
  logic wide_high;

  assign wide_index = $clog2(NumWide)'((addr_i - RegCyclesLo) >> 3);
  assign wide_low   = addr_i >= RegCyclesLo && addr_i <= RegCbReadsHi && !addr_i[2];
  assign wide_high  = addr_i >= RegCyclesLo && addr_i <= RegCbReadsHi && addr_i[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= '0;
    end else if (read_i && wide_low) begin
      snapshot_q[wide_index] <= high_q[wide_index] + 32'(carry_q[wide_index]);
    end
  end

  always_comb begin
    hit_o   = 1'b1;
    rdata_o = '0;
    if (wide_low) begin
      rdata_o = low_q[wide_index];
    end else if (wide_high) begin
      rdata_o = snapshot_q[wide_index];
    end else begin
      case (addr_i)
        RegAccepted: rdata_o = narrow_q[0];
        RegRejected: rdata_o = narrow_q[1];
        RegSquashes: rdata_o = narrow_q[2];
        RegSteps: rdata_o = narrow_q[3];
        RegLastRestart: rdata_o = 32'(last_restart_q);
        default: hit_o = 1'b0;
      endcase
    end
  end

  `FN_ASSERT(a_wide_map, read_i && wide_low |-> (RegCyclesLo + 12'(8 * wide_index)) == addr_i)

endmodule
