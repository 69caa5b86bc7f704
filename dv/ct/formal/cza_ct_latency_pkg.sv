package cza_ct_latency_pkg;

  import cza_ct_pkg::MAINT_INTERVAL;

  // worst-case cycles of the result latency bound
  localparam int unsigned LATENCY_TO_ISSUE = 6;
  localparam int unsigned LATENCY_RELOCATION = 29;
  localparam int unsigned LATENCY_RESOLVE = 2;
  localparam int unsigned LATENCY_HOLD = 3;
  localparam int unsigned LATENCY_ROW_HAZARD = 4;
  localparam int unsigned LATENCY_EVENT_ROOM = 10;
  localparam int unsigned LATENCY_EXTRA_SLOTS = 2;

  // a creating packet issues, passes C and U, and relocates in three steps before the next
  // issue
  localparam int unsigned LATENCY_PER_REQUEST = 3 + LATENCY_RELOCATION;
  localparam int unsigned LATENCY_ALONE = LATENCY_TO_ISSUE + LATENCY_PER_REQUEST
                                          + LATENCY_RESOLVE;
  localparam int unsigned LATENCY_SCAN_SLOT = LATENCY_HOLD + LATENCY_ROW_HAZARD
                                              + LATENCY_EVENT_ROOM;
  localparam int unsigned LATENCY_COMMAND_SLOT = LATENCY_HOLD + LATENCY_EVENT_ROOM
                                                 + LATENCY_PER_REQUEST;

  // a bank loses at most one slot's cycles in every maintenance interval, so the work of the
  // requests and the two extra slots is stretched by interval / (interval - slot)
  function automatic int unsigned ct_latency_bound(input int unsigned inflight,
                                                   input logic commands);
    int unsigned slot;
    int unsigned work;
    slot = commands ? LATENCY_COMMAND_SLOT : LATENCY_SCAN_SLOT;
    work = LATENCY_ALONE + LATENCY_PER_REQUEST * (inflight - 1) + LATENCY_EXTRA_SLOTS * slot;
    return (MAINT_INTERVAL * work + MAINT_INTERVAL - slot - 1) / (MAINT_INTERVAL - slot);
  endfunction

endpackage
