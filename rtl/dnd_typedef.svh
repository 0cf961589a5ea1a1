// AXI4 write master types for a chosen data width

`ifndef DND_TYPEDEF_SVH
`define DND_TYPEDEF_SVH

// Declare <prefix>_w_t, <prefix>_req_t and <prefix>_rsp_t for a data width in bits
`define DND_AXI_TYPEDEF(prefix, data_width) \
  typedef struct packed { \
    logic [(data_width)-1:0] data; \
    logic [(data_width)/8-1:0] strb; \
    logic last; \
  } prefix``_w_t; \
  typedef struct packed { \
    dnd_pkg::axi_aw_t aw; \
    logic aw_valid; \
    prefix``_w_t w; \
    logic w_valid; \
    logic b_ready; \
  } prefix``_req_t; \
  typedef struct packed { \
    logic aw_ready; \
    logic w_ready; \
    dnd_pkg::axi_b_t b; \
    logic b_valid; \
  } prefix``_rsp_t;

`endif
