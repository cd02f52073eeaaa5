// vfrec7 and vfrsqrt7 sweep

#include <stdint.h>

struct sweep_input {
  uint64_t value;
  uint8_t format;
  uint8_t op;
  uint8_t rm;
  uint8_t pad[5];
};

struct sweep_output {
  uint64_t value;
  uint64_t flags;
};

extern const uint64_t sweep_count;
extern const struct sweep_input sweep_inputs[];
extern struct sweep_output begin_signature[];

enum { FORMAT_F16 = 1, FORMAT_F32 = 2, FORMAT_F64 = 3 };
enum { OP_REC7 = 0, OP_RSQRT7 = 1 };

// One element at vl=1, so the flags belong to this input alone
#define ESTIMATE(name, sew, insn)                                              \
  static uint64_t name(const void *in, void *out) {                           \
    uint64_t flags;                                                           \
    asm volatile("vsetivli zero, 1, e" #sew ", m1, ta, ma\n\t"                \
                 "vle" #sew ".v v1, (%1)\n\t"                                 \
                 "csrwi fflags, 0\n\t"                                        \
                 insn " v2, v1\n\t"                                           \
                 "vse" #sew ".v v2, (%2)\n\t"                                 \
                 "frflags %0"                                                 \
                 : "=r"(flags)                                                \
                 : "r"(in), "r"(out)                                          \
                 : "memory", "v1", "v2");                                     \
    return flags;                                                             \
  }

ESTIMATE(rec7_f16, 16, "vfrec7.v")
ESTIMATE(rec7_f32, 32, "vfrec7.v")
ESTIMATE(rec7_f64, 64, "vfrec7.v")
ESTIMATE(rsqrt7_f16, 16, "vfrsqrt7.v")
ESTIMATE(rsqrt7_f32, 32, "vfrsqrt7.v")
ESTIMATE(rsqrt7_f64, 64, "vfrsqrt7.v")

int main(void) {
  uint64_t rm = 0;
  asm volatile("fsrm %0" : : "r"(rm));

  for (uint64_t i = 0; i < sweep_count; i++) {
    const struct sweep_input *in = &sweep_inputs[i];
    struct sweep_output *out = &begin_signature[i];
    uint64_t flags = 0;

    // Write frm only when the mode changes
    if (in->rm != rm) {
      rm = in->rm;
      asm volatile("fsrm %0" : : "r"(rm));
    }

    out->value = 0;
    if (in->op == OP_REC7) {
      if (in->format == FORMAT_F16) flags = rec7_f16(&in->value, &out->value);
      else if (in->format == FORMAT_F32) flags = rec7_f32(&in->value, &out->value);
      else flags = rec7_f64(&in->value, &out->value);
    } else {
      if (in->format == FORMAT_F16) flags = rsqrt7_f16(&in->value, &out->value);
      else if (in->format == FORMAT_F32) flags = rsqrt7_f32(&in->value, &out->value);
      else flags = rsqrt7_f64(&in->value, &out->value);
    }
    out->flags = flags;
  }
  return 0;
}
