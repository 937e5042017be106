// Fault sources and widths of the fault unit
package fn_fault_pkg;

  // Fault sources in priority order, first wins the record of a cycle
  typedef enum int unsigned {
    SourceSched = 0,
    SourceDma   = 1,
    SourceNms   = 2,
    SourceHist  = 3,
    SourceWdog  = 4,
    SourceHost  = 5
  } fault_source_e;
  localparam int unsigned NumSources = 6;

  localparam int unsigned WdogW = 32;
  localparam int unsigned RetryW = 8;
  localparam int unsigned StaleIncW = 3;

  // The token history belongs to the target
  localparam fn_pkg::ctx_t HistCtx = 1'b0;

endpackage
