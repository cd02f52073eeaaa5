// Vector CSRs and speculative vector state

module spw_csr_file
  import spw_pkg::*;
  import spw_if_pkg::*;
  import spw_fp_pkg::*;
  import spw_isa_pkg::*;
  import spw_dispatch_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Speculative state seen by decode
    output vtype_t spec_vtype_o,
    output vl_t spec_vl_o,
    output vl_t spec_vstart_o,
    output rm_e frm_o,
    output logic [1:0] vxrm_o,

    // Decode-stage updates
    input logic decode_update_i,
    input logic decode_vset_i,
    input vtype_t decode_vtype_i,
    input vl_t decode_vl_i,

    // Forwarded CSR instruction
    input csr_access_t csr_i,
    output logic csr_legal_o,
    output logic csr_waits_complete_o,
    output xlen_t csr_rdata_o,
    input logic csr_exec_i,

    // Report commit
    input logic commit_valid_i,
    input logic commit_vset_i,
    input vtype_t commit_vtype_i,
    input vl_t commit_vl_i,
    input logic commit_vstart_valid_i,
    input vl_t commit_vstart_i,
    input logic commit_trim_i,
    input vl_t commit_new_vl_i,

    // Restore after a discard
    input logic restore_i,

    // Flag accumulation from completions
    input logic accrue_valid_i,
    input fflags_t accrue_fflags_i,
    input logic accrue_vxsat_i,

    // Error record
    input err_record_t err_record_i,
    output logic err_clear_o
);

  localparam int unsigned VstartW = $clog2(VLMAX_MAX);

  // Leave reset with vill set, so vector instructions trap until a vsetvl
  localparam vtype_t VtypeReset = '{
      vill: 1'b1,
      vma: 1'b0,
      vta: 1'b0,
      vsew: 3'd0,
      vlmul: LMUL_1
  };

  vtype_t spec_vtype_q;
  vl_t spec_vl_q;
  vl_t spec_vstart_q;
  vtype_t vtype_q;
  vl_t vl_q;
  vl_t vstart_q;
  logic [2:0] frm_q;
  logic [1:0] vxrm_q;
  logic vxsat_q;
  fflags_t fflags_q;
  logic err_clear_q;

  logic known;
  logic read_only;
  xlen_t old_value;
  xlen_t new_value;

  // Classify the CSR number
  always_comb begin
    known = 1'b1;
    read_only = 1'b0;
    csr_waits_complete_o = 1'b0;
    old_value = '0;
    unique case (csr_i.addr)
      CSR_FFLAGS: begin
        old_value = xlen_t'(fflags_q);
        csr_waits_complete_o = 1'b1;
      end
      CSR_FRM: old_value = xlen_t'(frm_q);
      CSR_FCSR: begin
        old_value = xlen_t'({frm_q, fflags_q});
        csr_waits_complete_o = 1'b1;
      end
      CSR_VSTART: old_value = xlen_t'(vstart_q);
      CSR_VXSAT: begin
        old_value = xlen_t'(vxsat_q);
        csr_waits_complete_o = 1'b1;
      end
      CSR_VXRM: old_value = xlen_t'(vxrm_q);
      CSR_VCSR: begin
        old_value = xlen_t'({vxrm_q, vxsat_q});
        csr_waits_complete_o = 1'b1;
      end
      CSR_VL: begin
        old_value = xlen_t'(vl_q);
        read_only = 1'b1;
      end
      CSR_VTYPE: begin
        old_value = {vtype_q.vill, 55'd0, vtype_q.vma, vtype_q.vta, vtype_q.vsew, vtype_q.vlmul};
        read_only = 1'b1;
      end
      CSR_VLENB: begin
        old_value = xlen_t'(VLENB);
        read_only = 1'b1;
      end
      CSR_SPWERRADDR: begin
        old_value = xlen_t'(err_record_i.addr);
        read_only = 1'b1;
      end
      CSR_SPWERRINFO: begin
        old_value[ERRINFO_VALID_BIT] = err_record_i.valid;
        old_value[ERRINFO_OVERFLOW_BIT] = err_record_i.overflow;
        old_value[ERRINFO_IS_WRITE_BIT] = err_record_i.is_write;
        old_value[ERRINFO_RESP_LSB+:2] = err_record_i.resp;
        old_value[ERRINFO_TAG_LSB+:TAG_W] = err_record_i.tag;
      end
      default: known = 1'b0;
    endcase
  end

  // Apply the read-modify-write of the funct3
  always_comb begin
    unique case (csr_i.funct3[1:0])
      2'b10:   new_value = old_value | csr_i.operand;
      2'b11:   new_value = old_value & ~csr_i.operand;
      default: new_value = csr_i.operand;
    endcase
  end

  assign csr_legal_o = known && (csr_i.funct3[1:0] != 2'b00) && !(read_only && csr_i.writes);
  assign csr_rdata_o = old_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_vtype_q <= VtypeReset;
      spec_vl_q <= '0;
      spec_vstart_q <= '0;
      vtype_q <= VtypeReset;
      vl_q <= '0;
      vstart_q <= '0;
      frm_q <= '0;
      vxrm_q <= '0;
      vxsat_q <= 1'b0;
      fflags_q <= '0;
      err_clear_q <= 1'b0;
    end else begin
      err_clear_q <= 1'b0;

      // Track decode
      if (decode_update_i) begin
        spec_vstart_q <= '0;
        if (decode_vset_i) begin
          spec_vtype_q <= decode_vtype_i;
          spec_vl_q <= decode_vl_i;
        end
      end

      // Follow reports into the committed copies
      if (commit_valid_i) begin
        if (commit_vset_i) begin
          vtype_q <= commit_vtype_i;
          vl_q <= commit_vl_i;
        end
        if (commit_vstart_valid_i) begin
          vstart_q <= commit_vstart_i;
        end
        if (commit_trim_i) begin
          vl_q <= commit_new_vl_i;
          spec_vl_q <= commit_new_vl_i;
        end
      end

      // Accrue flags of completed instructions
      if (accrue_valid_i) begin
        fflags_q <= fflags_q | accrue_fflags_i;
        vxsat_q  <= vxsat_q | accrue_vxsat_i;
      end

      // Execute a forwarded CSR write
      if (csr_exec_i && csr_i.writes) begin
        unique case (csr_i.addr)
          CSR_FFLAGS: fflags_q <= new_value[4:0];
          CSR_FRM: frm_q <= new_value[2:0];
          CSR_FCSR: begin
            fflags_q <= new_value[4:0];
            frm_q <= new_value[FCSR_FRM_LSB+:3];
          end
          CSR_VSTART: begin
            vstart_q <= vl_t'(new_value[VstartW-1:0]);
            spec_vstart_q <= vl_t'(new_value[VstartW-1:0]);
          end
          CSR_VXSAT: vxsat_q <= new_value[0];
          CSR_VXRM: vxrm_q <= new_value[1:0];
          CSR_VCSR: begin
            vxsat_q <= new_value[VCSR_VXSAT_BIT];
            vxrm_q  <= new_value[VCSR_VXRM_LSB+:2];
          end
          // Clear the error record on a 1 in bit 0 of the operand of a write or set. Bit 0 of
          // new_value would also be 1 for any set or clear while the record is valid.
          CSR_SPWERRINFO:
          err_clear_q <= (csr_i.funct3[1:0] != 2'b11) && csr_i.operand[ERRINFO_VALID_BIT];
          default: ;
        endcase
      end

      // Restore the speculative copies while the old stream is dropped
      if (restore_i) begin
        spec_vtype_q <= vtype_q;
        spec_vl_q <= vl_q;
        spec_vstart_q <= vstart_q;
      end
    end
  end

  assign spec_vtype_o = spec_vtype_q;
  assign spec_vl_o = spec_vl_q;
  assign spec_vstart_o = spec_vstart_q;
  assign frm_o = rm_e'(frm_q);
  assign vxrm_o = vxrm_q;
  assign err_clear_o = err_clear_q;

`ifndef SYNTHESIS
  vl_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spec_vl_q <= vl_t'(VLMAX_MAX) && vl_q <= vl_t'(VLMAX_MAX));
  vill_clears_vl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vtype_q.vill |-> vl_q == '0);
  exec_is_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) csr_exec_i |-> csr_legal_o);
`endif

endmodule
