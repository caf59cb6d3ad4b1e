// Link receiver types

package bx_link_rx_pkg;

  localparam int unsigned RX_BUFFER_DEPTH = 64;

  // Word kinds in the receive buffer, equal to the low bits of the packet type
  typedef enum logic [1:0] {
    KIND_SINGLE = 2'd1,
    KIND_EPOCH = 2'd2,
    KIND_HEARTBEAT = 2'd3
  } bx_rx_kind_e;

  typedef struct packed {
    bx_rx_kind_e kind;
    logic [63:0] word;
  } bx_rx_entry_t;

endpackage
