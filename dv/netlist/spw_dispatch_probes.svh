  // Report queue allocation, taken from the RTL shadow for the order monitor
  if (1) begin : u_report_queue
    logic alloc_valid_i;
    logic alloc_ready_o;
    iid_t alloc_iid_o;
    rq_entry_t alloc_i;

    assign alloc_valid_i = u_rtl.u_report_queue.alloc_valid_i;
    assign alloc_ready_o = u_rtl.u_report_queue.alloc_ready_o;
    assign alloc_iid_o = u_rtl.u_report_queue.alloc_iid_o;
    assign alloc_i = u_rtl.u_report_queue.alloc_i;
  end
