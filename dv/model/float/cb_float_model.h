// Floating-point CA-SCL decoder

#ifndef CB_FLOAT_MODEL_H
#define CB_FLOAT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

enum cb_float_status {
  CB_FLOAT_FAIL = 0,
  CB_FLOAT_PASS = 1,
  CB_FLOAT_BAD_ARGUMENT = -1
};

// One code. frozen[i] is 1 for a frozen u_i, interleaver[k] = Pi(k) so that
// c'_k = c_{Pi(k)}, and padded_size is A'. PBCH has no leading ones and no
// RNTI mask.
typedef struct {
  int n_log2;
  int k;
  int padded_size;
  int pbch;
  const uint8_t *frozen;
  const int32_t *interleaver;
} cb_float_code;

// Decoder options. min_sum selects f = sign x min and the metric
// PM += |L| on a disagreeing decision instead of the exact forms.
typedef struct {
  int list_size;
  int min_sum;
} cb_float_options;

// Outcome. bits holds c (payload then CRC) of the chosen path. rnti_index is
// the lowest passing RNTI index, 0 for a passing PBCH and -1 on failure.
typedef struct {
  int status;
  int rnti_index;
  double metric;
  uint8_t bits[164];
} cb_float_result;

// Decode N d-domain LLRs (positive favours 0, +INFINITY allowed for
// shortened positions). Returns the status, also stored in result.
int cb_float_decode(const cb_float_code *code, const cb_float_options *options,
                    const double *llrs, const uint16_t *rntis, int rnti_count,
                    cb_float_result *result);

#ifdef __cplusplus
}
#endif

#endif
