// Spike trace reader

package spw_sw_trace_pkg;

  localparam int unsigned VlenBytes = 64;

  // Scalar result kinds of a trace step
  localparam int unsigned ScalarNone = 0;
  localparam int unsigned ScalarX = 1;
  localparam int unsigned ScalarF = 2;

  // CSR numbers as Spike logs them
  localparam int unsigned CsrFflags = 'h001;
  localparam int unsigned CsrFrm = 'h002;
  localparam int unsigned CsrVstart = 'h008;
  localparam int unsigned CsrVxsat = 'h009;
  localparam int unsigned CsrVxrm = 'h00A;
  localparam int unsigned CsrVl = 'hC20;
  localparam int unsigned CsrVtype = 'hC21;

  // One vector instruction as Spike executed it
  class sw_step;
    logic [31:0] insn;
    logic [63:0] rs1;
    logic [63:0] rs2;
    logic [63:0] frs1;
    int unsigned scalar_kind;
    logic [63:0] scalar;
    int unsigned vreg_number[$];
    logic [511:0] vreg_value[$];
    int unsigned csr_number[$];
    logic [63:0] csr_value[$];
  endclass

  class sw_trace;
    sw_step steps[$];
    byte unsigned image[longint unsigned];
    logic [511:0] final_vreg[32];
    byte unsigned stored[longint unsigned];

    // Read the file that spike_trace.py writes, 0 on a format error
    function bit read(string path);
      int fd;
      string kind;
      int fields;
      sw_step step;
      longint unsigned address;
      int unsigned number;
      int unsigned value_byte;
      logic [511:0] wide;
      logic [63:0] value;
      int unsigned vreg_count;
      int unsigned csr_count;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while (!$feof(
          fd
      )) begin
        fields = $fscanf(fd, "%s", kind);
        if (fields != 1) break;
        case (kind)
          "I": begin
            step = new();
            fields = $fscanf(
                fd,
                "%h %h %h %h %d %h %d %d\n",
                step.insn,
                step.rs1,
                step.rs2,
                step.frs1,
                step.scalar_kind,
                step.scalar,
                vreg_count,
                csr_count
            );
            if (fields != 8) return 0;
            steps.push_back(step);
          end
          "V": begin
            if (steps.size() == 0 || $fscanf(fd, "%d %h\n", number, wide) != 2) return 0;
            steps[$].vreg_number.push_back(number);
            steps[$].vreg_value.push_back(wide);
          end
          "C": begin
            if (steps.size() == 0 || $fscanf(fd, "%h %h\n", number, value) != 2) return 0;
            steps[$].csr_number.push_back(number);
            steps[$].csr_value.push_back(value);
          end
          "M": begin
            if ($fscanf(fd, "%h %h\n", address, value_byte) != 2) return 0;
            image[address] = 8'(value_byte);
          end
          "R": begin
            if ($fscanf(fd, "%d %h\n", number, wide) != 2 || number > 31) return 0;
            final_vreg[number] = wide;
          end
          "S": begin
            if ($fscanf(fd, "%h %h\n", address, value_byte) != 2) return 0;
            stored[address] = 8'(value_byte);
          end
          "E": begin
            $fclose(fd);
            return 1;
          end
          default: return 0;
        endcase
      end
      $fclose(fd);
      return 0;
    endfunction
  endclass

endpackage
