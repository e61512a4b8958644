// C interface of the decoder model

#include <cstring>

#include "cbm.h"
#include "cbm_model.h"

namespace {

bool g_terminate_on_last = false;

bool pair_code(int a_len, int pbch, int al, cbm::Code &code) {
  if (al != 1 && al != 2 && al != 4 && al != 8 && al != 16) return false;
  if (pbch && al != 8) return false;
  if (!pbch && (a_len < 1 || a_len > cbm::kMaxA)) return false;
  int padded = pbch ? a_len : (a_len < cbm::kMinA ? cbm::kMinA : a_len);
  return cbm::build_code(padded, pbch != 0, cbm::kLlrsPerCce * al, code);
}

cbm::PairConfig pair_config(const cbm::Code &code, int list_size, int rnti_count,
                            const uint16_t *rnti) {
  cbm::PairConfig config;
  config.a_len = code.a_len;
  config.pbch = code.pbch;
  config.list_size = list_size;
  config.rnti_count = code.pbch ? 0 : rnti_count;
  for (int r = 0; r < config.rnti_count; r++) config.rnti[r] = rnti[r];
  config.terminate_on_last = g_terminate_on_last;
  return config;
}

bool config_ok(int list_size, int rnti_count) {
  return list_size >= 1 && list_size <= cbm::kMaxL && rnti_count >= 0 &&
         rnti_count <= cbm::kMaxRntis;
}

void store(const cbm::PairResult &from, cbm_result_t *to) {
  to->status = from.status;
  to->rnti_index = from.rnti_index;
  to->metric = from.metric;
  to->leaves = from.leaves;
  std::memcpy(to->payload, from.payload.data(), CBM_MAX_A);
  for (int k = 0; k < CBM_NUM_CHECKPOINTS; k++) {
    to->checkpoint_metric[k] = from.checkpoint_metric[k];
    to->checkpoint_weight[k] = from.checkpoint_weight[k];
  }
}

void clear(cbm_result_t *result, int status) {
  std::memset(result, 0, sizeof(*result));
  result->status = status;
  result->rnti_index = CBM_RNTI_NONE;
  for (int k = 0; k < CBM_NUM_CHECKPOINTS; k++)
    result->checkpoint_metric[k] = result->checkpoint_weight[k] = -1;
}

}  // namespace

extern "C" {

int cbm_image_check(const uint8_t *image) { return cbm::image_crc_ok(image) ? 1 : 0; }

int cbm_code_params(int a_len, int pbch, int al, int *n_log2, int *mode, int *k,
                    uint8_t *frozen) {
  cbm::Code code;
  if (!pair_code(a_len, pbch, al, code)) return -1;
  if (n_log2) *n_log2 = code.n_log2;
  if (mode) *mode = code.mode;
  if (k) *k = code.k;
  if (frozen) std::memcpy(frozen, code.frozen.data(), code.n);
  return 0;
}

int cbm_code_class(int a_len, int pbch, int al) {
  cbm::Code code;
  if (!pair_code(a_len, pbch, al, code)) return -1;
  return code.code_class;
}

int cbm_rate_recover(const int8_t *llr, int a_len, int pbch, int al, int16_t *values) {
  cbm::Code code;
  if (!pair_code(a_len, pbch, al, code)) return -1;
  std::vector<int> recovered = cbm::rate_recover(code, llr);
  for (int i = 0; i < code.n; i++) values[i] = static_cast<int16_t>(recovered[i]);
  return code.n;
}

int cbm_quantize(const uint8_t *image, int value) {
  cbm::TableSet set;
  cbm::parse_image(image, set);
  return cbm::quantize(set, value);
}

int cbm_stop_bit(const uint8_t *image, int a_len, int pbch, int al) {
  cbm::Code code;
  if (!pair_code(a_len, pbch, al, code)) return -1;
  cbm::TableSet set;
  cbm::parse_image(image, set);
  return cbm::stop_bit(set, code, al) ? 1 : 0;
}

int cbm_choose_set(const int8_t *llr, int e, const uint16_t *boundary, int force,
                   int forced_set) {
  if (force) return forced_set & 0xF;
  return cbm::choose_set(llr, e, boundary);
}

int cbm_decode_pair(const int8_t *llr, int a_len, int pbch, int al, int list_size,
                    int rnti_count, const uint16_t *rnti, const uint8_t *image,
                    cbm_result_t *result) {
  cbm::Code code;
  clear(result, CBM_STATUS_INVALID);
  if (!config_ok(list_size, rnti_count) || !pair_code(a_len, pbch, al, code))
    return result->status;

  cbm::TableSet set;
  cbm::parse_image(image, set);
  store(cbm::decode_llrs(code, set, pair_config(code, list_size, rnti_count, rnti), llr), result);
  return result->status;
}

int cbm_decode_snapshot(const int8_t *llr, int a_len, int pbch, int al, int list_size,
                        int rnti_count, const uint16_t *rnti, const uint8_t *images,
                        int set_valid, const uint16_t *boundary, int force, int forced_set,
                        cbm_result_t *result) {
  cbm::Code code;
  clear(result, CBM_STATUS_INVALID);
  if (!config_ok(list_size, rnti_count) || !pair_code(a_len, pbch, al, code))
    return result->status;

  // Choose the set, then decode with its image
  int chosen = cbm_choose_set(llr, code.e, boundary, force, forced_set);
  if (!((set_valid >> chosen) & 1)) {
    clear(result, CBM_STATUS_NO_TABLE);
    result->set = chosen;
    return result->status;
  }
  cbm::TableSet set;
  cbm::parse_image(images + chosen * CBM_IMAGE_BYTES, set);

  // Stop a pair whose set came from its mean magnitude
  if (!force && cbm::stop_bit(set, code, al)) {
    clear(result, CBM_STATUS_EARLY_TERM);
    result->set = chosen;
    return result->status;
  }

  store(cbm::decode_llrs(code, set, pair_config(code, list_size, rnti_count, rnti), llr), result);
  result->set = chosen;
  return result->status;
}

int cbm_decode_indices(const uint8_t *indices, int a_len, int pbch, int al, int list_size,
                       int rnti_count, const uint16_t *rnti, const uint8_t *image,
                       cbm_result_t *result) {
  cbm::Code code;
  clear(result, CBM_STATUS_INVALID);
  if (!config_ok(list_size, rnti_count) || !pair_code(a_len, pbch, al, code))
    return result->status;

  cbm::TableSet set;
  cbm::parse_image(image, set);
  std::vector<uint8_t> channel(indices, indices + code.n);
  for (uint8_t &index : channel) index &= 0xF;
  store(cbm::decode(code, set, pair_config(code, list_size, rnti_count, rnti), channel), result);
  return result->status;
}

void cbm_set_terminate_on_last(int enable) { g_terminate_on_last = enable != 0; }

}  // extern "C"
