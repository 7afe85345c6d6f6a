// AXI4 channel and bundle types for one address, data and ID width
`ifndef BV_AXI_TYPEDEF_SVH
`define BV_AXI_TYPEDEF_SVH

`define BV_AXI_TYPEDEF(name, addr_w, data_w, id_w) \
  typedef struct packed { \
    logic [id_w-1:0]   id; \
    logic [addr_w-1:0] addr; \
    logic [7:0]        len; \
    logic [2:0]        size; \
    logic [1:0]        burst; \
    logic [3:0]        cache; \
    logic [2:0]        prot; \
  } name``_ax_t; \
  typedef struct packed { \
    logic [data_w-1:0]   data; \
    logic [data_w/8-1:0] strb; \
    logic                last; \
  } name``_w_t; \
  typedef struct packed { \
    logic [id_w-1:0] id; \
    logic [1:0]      resp; \
  } name``_b_t; \
  typedef struct packed { \
    logic [id_w-1:0]   id; \
    logic [data_w-1:0] data; \
    logic [1:0]        resp; \
    logic              last; \
  } name``_r_t; \
  typedef struct packed { \
    name``_ax_t aw; \
    logic       aw_valid; \
    name``_w_t  w; \
    logic       w_valid; \
    logic       b_ready; \
    name``_ax_t ar; \
    logic       ar_valid; \
    logic       r_ready; \
  } name``_req_t; \
  typedef struct packed { \
    logic      aw_ready; \
    logic      w_ready; \
    name``_b_t b; \
    logic      b_valid; \
    logic      ar_ready; \
    name``_r_t r; \
    logic      r_valid; \
  } name``_rsp_t;

`endif
