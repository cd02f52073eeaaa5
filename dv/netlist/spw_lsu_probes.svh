  // Store writes for the order monitor, taken from the RTL shadow
  if (1) begin : u_store
    logic any_fire;
    qidx_t fire_qidx;
    lsu_entry_t [QUEUE_DEPTH-1:0] ent_i;

    assign any_fire = u_rtl.u_store.any_fire;
    assign fire_qidx = u_rtl.u_store.fire_qidx;
    assign ent_i = u_rtl.u_store.ent_i;
  end

  // Read slots for the slot reuse test, taken from the RTL shadow
  if (1) begin : u_load
    logic ar_valid_o;
    axi_ax_t ar_o;
    logic slot_alloc;
    logic free_fire;
    int unsigned alloc_slot;
    int unsigned slot_head_q;

    assign ar_valid_o = u_rtl.u_load.ar_valid_o;
    assign ar_o = u_rtl.u_load.ar_o;
    assign slot_alloc = u_rtl.u_load.slot_alloc;
    assign free_fire = u_rtl.u_load.free_fire;
    assign alloc_slot = int'(u_rtl.u_load.alloc_slot);
    assign slot_head_q = int'(u_rtl.u_load.slot_head_q);
  end
