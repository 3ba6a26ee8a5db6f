#include <cstdint>
#include <cstring>

#include "omp_model.h"

extern "C" {

// info: stop, support, iterations, rejects, energy bits, width flags, Q columns, energies
int omp_capi_run(int m, int n, int k, const uint32_t* dict, const uint32_t* pilots,
                 uint32_t threshold, uint32_t pivot_threshold, int reject_limit,
                 uint32_t stall_ratio, int64_t* info, int32_t* atoms, uint32_t* coefs,
                 int16_t* q, int64_t* range_max, int64_t* range_events, uint32_t* energies,
                 int energies_room) {
  omp::Job job;
  job.m = m;
  job.n = n;
  job.k = k;
  job.threshold = threshold;
  omp::Tune tune;
  tune.pivot_threshold = pivot_threshold;
  tune.reject_limit = reject_limit;
  tune.stall_ratio = stall_ratio;
  omp::Result r = omp::run_job(dict, pilots, job, tune);

  info[0] = r.stop;
  info[1] = r.support;
  info[2] = r.iterations;
  info[3] = r.rejects;
  info[4] = r.energy;
  info[5] = r.ranges.flags;
  info[6] = int64_t(r.q_re.size());
  info[7] = int64_t(r.energies.size());
  for (int i = 0; i < r.support; ++i) {
    atoms[i] = r.atoms[i];
    coefs[2 * i] = r.coef_re[i];
    coefs[2 * i + 1] = r.coef_im[i];
  }
  for (size_t j = 0; j < r.q_re.size() && j < size_t(k); ++j) {
    for (int row = 0; row < m; ++row) {
      q[(j * m + row) * 2] = int16_t(r.q_re[j][row]);
      q[(j * m + row) * 2 + 1] = int16_t(r.q_im[j][row]);
    }
  }
  for (int i = 0; i < omp::kQtyCount; ++i) {
    range_max[i] = r.ranges.max_abs[i];
    range_events[i] = r.ranges.sat_events[i];
  }
  for (size_t i = 0; i < r.energies.size() && i < size_t(energies_room); ++i) {
    energies[i] = r.energies[i];
  }
  return 0;
}

int omp_capi_quantity_count() { return omp::kQtyCount; }

const char* omp_capi_quantity_name(int quantity) { return omp::quantity_info(quantity).name; }

int omp_capi_quantity_width(int quantity) { return omp::quantity_info(quantity).width; }

int omp_capi_quantity_saturated(int quantity) {
  return omp::quantity_info(quantity).saturated ? 1 : 0;
}

uint32_t omp_capi_f32(int64_t v, int e) { return omp::bits_of(omp::f32(v, e)); }

uint32_t omp_capi_fma(uint32_t a, uint32_t b, uint32_t c) {
  return omp::bits_of(omp::fma32(omp::float_of(a), omp::float_of(b), omp::float_of(c)));
}

uint32_t omp_capi_rsqrt(uint32_t s) { return omp::bits_of(omp::rsqrt32(omp::float_of(s))); }

uint32_t omp_capi_crc(const uint32_t* words, int64_t count) {
  return omp::dict_crc(words, size_t(count));
}

}  // extern "C"
