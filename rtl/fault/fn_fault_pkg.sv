// Fault sources and widths of the fault unit
package fn_fault_pkg;

  // Fault sources in priority order, first wins the record of a cycle
  typedef enum int unsigned {
    SourceSched = 0,
    SourceDma   = 1,
    SourceHist  = 2,
    SourceWdog  = 3,
    SourceHost  = 4
  } fault_source_e;
  localparam int unsigned NumSources = 5;

  localparam int unsigned WdogW = 32;
  localparam int unsigned RetryW = 8;
  localparam int unsigned StaleW = 32;
  localparam int unsigned StaleIncW = 2;

  // The token history belongs to the target
  localparam fn_pkg::ctx_t HistCtx = 1'b0;

endpackage
