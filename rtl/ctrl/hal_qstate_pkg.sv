package hal_qstate_pkg;
  import hal_pkg::*;

  // queue configuration kept in memory
  typedef struct packed {
    page_addr_t base;
    logic [HOST_QID_W-1:0] host_qid;
  } sq_config_t;

  typedef struct packed {
    page_addr_t base;
    vec_t vector;
    logic ien;
  } cq_config_t;

  // modulo arithmetic on a ring of size + 1 entries

  // the wrapped sum is formed beside the plain one and chosen by its sign, which keeps the
  // add, compare and subtract off one chain. Adding ~size subtracts size + 1.
  function automatic qptr_t ring_advance(qptr_t pointer, logic [PICK_CNT_W-1:0] count, qptr_t size);
    qptr_t sum;
    logic [QPTR_W+1:0] wrapped;
    sum = pointer + qptr_t'(count);
    wrapped = {2'b00, pointer} + (QPTR_W + 2)'(count) + {2'b11, ~size};
    return wrapped[QPTR_W+1] ? sum : qptr_t'(wrapped);
  endfunction

  function automatic logic [QPTR_W:0] ring_distance(qptr_t from, qptr_t to, qptr_t size);
    logic [QPTR_W:0] difference;
    difference = {1'b0, to} - {1'b0, from};
    if (to < from) begin
      difference = difference + {1'b0, size} + (QPTR_W + 1)'(1);
    end
    return difference;
  endfunction

  // value lies in the half-open ring range [first, last), equal bounds span the ring
  function automatic logic in_ring_open(qptr_t value, qptr_t first, qptr_t last);
    if (first == last) begin
      return 1'b1;
    end
    if (first < last) begin
      return value >= first && value < last;
    end
    return value >= first || value < last;
  endfunction

  // value lies in the closed ring range [first, last]
  function automatic logic in_ring_closed(qptr_t value, qptr_t first, qptr_t last);
    if (first <= last) begin
      return value >= first && value <= last;
    end
    return value >= first || value <= last;
  endfunction

endpackage
