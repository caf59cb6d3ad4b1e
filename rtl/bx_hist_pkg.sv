// Histogram cache operation codes

package bx_hist_pkg;

  // Operation of the access and update stages
  typedef enum logic [2:0] {
    RAM_NONE     = 3'd0,
    RAM_LINE     = 3'd1,
    RAM_DELTA    = 3'd2,
    RAM_ALLOCATE = 3'd3,
    RAM_REFILL   = 3'd4,
    RAM_FLUSH    = 3'd5
  } ram_kind_e;

endpackage
