package knp_icache_pkg;

  import knp_pkg::*;

  // sizes of the wait queue and the retry list, both powers of two
  localparam int unsigned ICACHE_QUEUE_DEPTH = 32;
  localparam int unsigned ICACHE_RETRY_DEPTH = 8;

  localparam int unsigned ICACHE_WAYS = 4;
  localparam int unsigned ICACHE_WAY_W = $clog2(ICACHE_WAYS);
  localparam int unsigned ICACHE_SET_W = 8;
  localparam int unsigned ICACHE_HALF_W = WINDOW_PARCELS * PARCEL_W;
  localparam int unsigned ICACHE_HALF_PD_W = WINDOW_PARCELS * $bits(knp_pd_t);
  localparam int unsigned ICACHE_LINE_ADDR_W = PA_W - 6;
  localparam int unsigned ICACHE_QUEUE_PTR_W = $clog2(ICACHE_QUEUE_DEPTH);
  localparam int unsigned ICACHE_QUEUE_CNT_W = $clog2(ICACHE_QUEUE_DEPTH + 1);
  localparam int unsigned ICACHE_RETRY_PTR_W = $clog2(ICACHE_RETRY_DEPTH);
  localparam int unsigned ICACHE_RETRY_CNT_W = $clog2(ICACHE_RETRY_DEPTH + 1);

  typedef logic [ICACHE_RETRY_PTR_W-1:0] knp_icache_slot_t;
  typedef logic [AXI_ID_W-1:0] knp_icache_id_t;

  // block waiting for a fill, an mshr or its turn
  typedef struct packed {
    knp_ftq_ptr_t           ptr;
    knp_vaddr_t             start;
    logic                   bad;
    logic                   part;
    logic                   missed;
    logic [1:0]             wait_line;
    knp_icache_id_t [1:0]   wait_id;
    logic [1:0]             wait_slot;
    knp_icache_slot_t [1:0] slot;
    logic                   wait_any;
    logic [1:0]             err;
  } knp_icache_wait_t;

  function automatic logic [ICACHE_WAY_W-1:0] way_of(logic [ICACHE_WAYS-1:0] onehot);
    logic [ICACHE_WAY_W-1:0] way;
    way = '0;
    for (int w = 0; w < ICACHE_WAYS; w++) begin
      if (onehot[w]) way = ICACHE_WAY_W'(w);
    end
    return way;
  endfunction

endpackage
