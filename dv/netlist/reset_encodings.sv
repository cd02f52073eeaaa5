// Packed encodings for the reset testbenches

// Icarus cannot read the packages, so this module runs in Verilator and prints the widths and the
// few packed values that reset_sequencer.sv and reset_lsu.sv drive and compare, as macros.
module reset_encodings
  import spw_pkg::*;
  import spw_fp_pkg::*;
  import spw_if_pkg::*;
;

  localparam int unsigned VaddIid = 5;
  localparam int unsigned LoadIid = 3;
  localparam logic [63:0] LoadBase = 64'h8000_1000;
  localparam logic [PPN_W-1:0] LoadPpn = PPN_W'('h12345);

  function automatic vopnd_t operand(int base);
    vopnd_t value;
    value = '0;
    value.valid = 1'b1;
    value.base = preg_t'(base);
    value.eew = EW32;
    return value;
  endfunction

  task automatic define(string name, int unsigned width, logic [1023:0] value);
    $display("`define %s %0d'h%0h", name, width, value & ((1024'(1) << width) - 1));
  endtask

  task automatic width(string name, int unsigned value);
    $display("`define %s %0d", name, value);
  endtask

  initial begin
    vinsn_t vadd;
    uop_t uop;
    uop_t uop_mask;
    lane_report_t lane_done;
    complete_t complete;
    complete_t complete_mask;
    mem_insn_t load;
    tlb_req_t tlb_req;
    tlb_resp_t tlb_resp;
    axi_req_t axi_req;
    axi_req_t axi_req_mask;
    axi_resp_t axi_resp;
    mem_report_t report;
    mem_report_t report_mask;

    // Sequencer: vadd.vv v8, v9, v10 at e32 with vl 4, one element group
    vadd = '0;
    vadd.iid = iid_t'(VaddIid);
    vadd.unit = UNIT_INT;
    vadd.op = uop_code_t'(INT_ADD);
    vadd.vd = operand(8);
    vadd.vs1 = operand(9);
    vadd.vs2 = operand(10);
    vadd.vm = 1'b1;
    vadd.sew = EW32;
    vadd.vl = vl_t'(4);
    vadd.evl = vl_t'(4);
    vadd.frm = RM_RNE;
    width("SEQ_VINSN_W", $bits(vinsn_t));
    define("SEQ_VADD", $bits(vinsn_t), 1024'(vadd));

    uop = '0;
    uop.iid = iid_t'(VaddIid);
    uop.op = uop_code_t'(INT_ADD);
    uop.sew = EW32;
    uop_mask = '0;
    uop_mask.iid = '1;
    uop_mask.op = '1;
    uop_mask.sew = ew_e'(2'b11);
    width("SEQ_UOP_W", $bits(uop_t));
    define("SEQ_UOP_VADD", $bits(uop_t), 1024'(uop));
    define("SEQ_UOP_MASK", $bits(uop_t), 1024'(uop_mask));

    lane_done = '0;
    lane_done.read_done[PORT_INT] = 1'b1;
    width("SEQ_LANE_REPORT_W", $bits(lane_report_t));
    define("SEQ_LANE_INT_READ", $bits(lane_report_t), 1024'(lane_done));
    lane_done = '0;
    lane_done.write_done[PORT_INT] = 1'b1;
    define("SEQ_LANE_INT_WRITE", $bits(lane_report_t), 1024'(lane_done));

    complete = '0;
    complete.iid = iid_t'(VaddIid);
    complete_mask = '0;
    complete_mask.iid = '1;
    complete_mask.fflags = '1;
    complete_mask.vxsat = 1'b1;
    width("SEQ_COMPLETE_W", $bits(complete_t));
    define("SEQ_COMPLETE_VADD", $bits(complete_t), 1024'(complete));
    define("SEQ_COMPLETE_MASK", $bits(complete_t), 1024'(complete_mask));
    width("SEQ_LDW_COUNT_W", $bits(ldw_count_t) * WINDOW_DEPTH);
    width("SEQ_LDW_GRANT_W", $bits(ldw_grant_t));
    width("SEQ_LSU_RD_W", $bits(lsu_rd_req_t));
    width("IID_MASK_W", $bits(iid_mask_t));
    width("IID_W", $bits(iid_t));
    width("NUM_LANES", NUM_LANES);
    width("EG_IDX_W", EG_IDX_W);
    width("FFLAGS_W", $bits(fflags_t));

    // LSU: vle32.v v8 of 16 elements from one page
    load = '0;
    load.iid = iid_t'(LoadIid);
    load.tag = tag_t'(LoadIid);
    load.mode = MEM_UNIT;
    load.eew = EW32;
    load.sew = EW32;
    load.vm = 1'b1;
    load.vd = vreg_t'(8);
    load.base = LoadBase;
    load.evl = vl_t'(16);
    width("LSU_MEM_INSN_W", $bits(mem_insn_t));
    define("LSU_VLE32", $bits(mem_insn_t), 1024'(load));

    tlb_req = '0;
    tlb_req.vpn = VPN_W'(LoadBase >> PAGE_BITS);
    width("LSU_TLB_REQ_W", $bits(tlb_req_t));
    define("LSU_TLB_REQ", $bits(tlb_req_t), 1024'(tlb_req));
    tlb_resp = '0;
    tlb_resp.ppn = LoadPpn;
    tlb_resp.fault = TLB_OK;
    width("LSU_TLB_RESP_W", $bits(tlb_resp_t));
    define("LSU_TLB_RESP", $bits(tlb_resp_t), 1024'(tlb_resp));

    axi_req = '0;
    axi_req.ar_valid = 1'b1;
    axi_req.ar.addr = axi_addr_t'({LoadPpn, PAGE_BITS'(0)});
    axi_req_mask = '0;
    axi_req_mask.ar_valid = 1'b1;
    axi_req_mask.ar.addr = '1;
    width("LSU_AXI_REQ_W", $bits(axi_req_t));
    define("LSU_AXI_AR", $bits(axi_req_t), 1024'(axi_req));
    define("LSU_AXI_AR_MASK", $bits(axi_req_t), 1024'(axi_req_mask));
    axi_req_mask = '0;
    axi_req_mask.ar_valid = 1'b1;
    define("LSU_AXI_AR_VALID", $bits(axi_req_t), 1024'(axi_req_mask));
    axi_req_mask = '0;
    axi_req_mask.aw_valid = 1'b1;
    axi_req_mask.w_valid = 1'b1;
    axi_req_mask.ar_valid = 1'b1;
    axi_req_mask.b_ready = 1'b1;
    axi_req_mask.r_ready = 1'b1;
    define("LSU_AXI_CONTROL_MASK", $bits(axi_req_t), 1024'(axi_req_mask));
    axi_resp = '0;
    axi_resp.aw_ready = 1'b1;
    axi_resp.ar_ready = 1'b1;
    axi_resp.w_ready = 1'b1;
    width("LSU_AXI_RESP_W", $bits(axi_resp_t));
    define("LSU_AXI_READY", $bits(axi_resp_t), 1024'(axi_resp));

    report = '0;
    report.iid = iid_t'(LoadIid);
    report_mask = '0;
    report_mask.iid = '1;
    report_mask.trap = 1'b1;
    width("LSU_REPORT_W", $bits(mem_report_t));
    define("LSU_REPORT_CLEAN", $bits(mem_report_t), 1024'(report));
    define("LSU_REPORT_MASK", $bits(mem_report_t), 1024'(report_mask));
    width("LSU_LANE_RD_W", $bits(raw_rd_t));
    width("LSU_LANE_WORD_W", $bits(lane_word_t));
    width("LSU_ERR_W", $bits(err_record_t));
    width("LSU_LANE_WR_W", $bits(raw_wr_t));
    $finish;
  end

endmodule
