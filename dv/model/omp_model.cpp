#include "omp_model.h"

#include <zlib.h>

#include <algorithm>
#include <cmath>
#include <cstring>
#include <sstream>

namespace omp {

namespace {

// QUANTITY TABLE
struct QuantityDef {
  QuantityInfo info;
  bool is_unsigned;
  int64_t low;  // smallest legal value for the shifts
};

const QuantityDef kQuantities[kQtyCount] = {
    {{"residual rm", 18, true}, false, 0},
    {{"broadcast rb", 16, true}, false, 0},
    {{"correlation c", 40, false}, false, 0},
    {{"shifted correlation cs", 18, true}, false, 0},
    {{"magnitude mag", 36, false}, true, 0},
    {{"working column xi", 18, true}, false, 0},
    {{"adder-tree sum", 48, false}, false, 0},
    {{"lane coefficient", 18, true}, false, 0},
    {{"reorthogonalization acc A", 40, false}, false, 0},
    {{"complex product", 37, false}, false, 0},
    {{"Q entry q", 16, true}, false, 0},
    {{"search shift sh", 31, false}, true, 0},
    {{"scale shift t", 23, false}, true, 1},
};

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

int bitlen(uint64_t x) {
  int n = 0;
  while (x != 0) {
    ++n;
    x >>= 1;
  }
  return n;
}

int64_t rhu(int64_t x, int s) {
  if (s <= 0) return x;
  return (x + (int64_t(1) << (s - 1))) >> s;
}

Cplx rhu(const Cplx& x, int s) { return {rhu(x.re, s), rhu(x.im, s)}; }

int64_t floor_div2(int64_t x) { return x >= 0 ? x / 2 : -((-x + 1) / 2); }

int64_t ceil_div2(int64_t x) { return -floor_div2(-x); }

Cplx unpack(uint32_t word) {
  return {int64_t(int16_t(word & 0xFFFFu)), int64_t(int16_t(word >> 16))};
}

// Tracks one quantity and clamps it when the spec saturates it.
class Lanes {
 public:
  explicit Lanes(RangeStats& stats) : stats_(stats) {}

  void see(int quantity, int64_t value) {
    int64_t magnitude = value < 0 ? -value : value;
    if (magnitude > stats_.max_abs[quantity]) stats_.max_abs[quantity] = magnitude;
    const QuantityDef& def = kQuantities[quantity];
    if (def.info.saturated) return;
    bool over;
    if (def.is_unsigned) {
      int64_t top = def.info.width >= 63 ? INT64_MAX : (int64_t(1) << def.info.width) - 1;
      if (quantity == kQtySearchShift || quantity == kQtyScaleShift) top = def.info.width;
      over = value < def.low || value > top;
    } else {
      int64_t top = (int64_t(1) << (def.info.width - 1)) - 1;
      over = value > top || value < -top - 1;
    }
    if (over) {
      stats_.flags |= 1u << quantity;
      ++stats_.sat_events[quantity];
    }
  }

  void see(int quantity, const Cplx& value) {
    see(quantity, value.re);
    see(quantity, value.im);
  }

  int64_t sat(int quantity, int64_t x) {
    see(quantity, x);
    int width = kQuantities[quantity].info.width;
    int64_t top = (int64_t(1) << (width - 1)) - 1;
    if (x > top) {
      ++stats_.sat_events[quantity];
      return top;
    }
    if (x < -top - 1) {
      ++stats_.sat_events[quantity];
      return -top - 1;
    }
    return x;
  }

  Cplx sat(int quantity, const Cplx& x) { return {sat(quantity, x.re), sat(quantity, x.im)}; }

  // a value the spec says cannot leave its width
  void must_fit(int quantity, const Cplx& x) {
    int64_t top = (int64_t(1) << (kQuantities[quantity].info.width - 1)) - 1;
    for (int64_t v : {x.re, x.im}) {
      if (v > top || v < -top - 1) {
        stats_.flags |= 1u << quantity;
        ++stats_.sat_events[quantity];
      }
    }
    see(quantity, x);
  }

  // conj(a) * b
  Cplx conj_mul(const Cplx& a, const Cplx& b) {
    Cplx p{a.re * b.re + a.im * b.im, a.re * b.im - a.im * b.re};
    see(kQtyProduct, p);
    return p;
  }

  // a * b
  Cplx mul(const Cplx& a, const Cplx& b) {
    Cplx p{a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
    see(kQtyProduct, p);
    return p;
  }

 private:
  RangeStats& stats_;
};

const uint8_t kRsqrtTable[64] = {
    254, 250, 247, 243, 240, 236, 233, 230, 228, 225, 222, 220, 217, 215, 212, 210,
    208, 206, 204, 202, 200, 198, 196, 194, 193, 191, 189, 188, 186, 185, 183, 182,
    180, 177, 174, 172, 169, 167, 165, 163, 161, 159, 157, 155, 154, 152, 150, 149,
    147, 146, 144, 143, 141, 140, 139, 137, 136, 135, 134, 133, 132, 131, 130, 129};

}  // namespace

// BINARY32 HELPERS
uint32_t bits_of(float x) {
  uint32_t bits;
  std::memcpy(&bits, &x, sizeof bits);
  return bits;
}

float float_of(uint32_t bits) {
  float x;
  std::memcpy(&x, &bits, sizeof x);
  return x;
}

float fma32(float a, float b, float c) {
  float r = std::fmaf(a, b, c);
  if (std::isnan(r)) return float_of(0x7FC00000u);
  return r;
}

float mul32(float a, float b) { return fma32(a, b, -0.0f); }

// Rounds v * 2^e to binary32 with integers only: the result is m * 2^q with m below 2^24.
float f32(int64_t v, int e) {
  if (v == 0) return 0.0f;
  uint32_t sign = v < 0 ? 0x80000000u : 0u;
  uint64_t u = v < 0 ? uint64_t(0) - uint64_t(v) : uint64_t(v);
  int top = bitlen(u) - 1 + e;
  int q = top - 23 > -149 ? top - 23 : -149;
  uint64_t m;
  if (e >= q) {
    m = u << (e - q);
  } else {
    int s = q - e;
    if (s >= 64) {
      m = 0;
    } else {
      uint64_t keep = u >> s;
      uint64_t rest = u & ((uint64_t(1) << s) - 1);
      uint64_t half = uint64_t(1) << (s - 1);
      m = keep;
      if (rest > half || (rest == half && (keep & 1))) ++m;
    }
  }
  if (m == (uint64_t(1) << 24)) {
    m >>= 1;
    ++q;
  }
  uint32_t bits;
  if (m < (uint64_t(1) << 23)) {
    bits = uint32_t(m);
  } else if (q + 150 >= 255) {
    bits = 0x7F800000u;
  } else {
    bits = (uint32_t(q + 150) << 23) + uint32_t(m - (uint64_t(1) << 23));
  }
  return float_of(sign | bits);
}

float rsqrt32(float s) {
  uint32_t bits = bits_of(s);
  int exponent = int((bits >> 23) & 0xFF) - 127;
  uint32_t fraction = bits & 0x7FFFFFu;
  bool odd = (exponent & 1) != 0;
  float mr = float_of((uint32_t(odd ? 128 : 127) << 23) | fraction);
  int h = odd ? (exponent - 1) / 2 : exponent / 2;
  int index = (odd ? 32 : 0) + int(fraction >> 18);
  float y = float(kRsqrtTable[index]) * (1.0f / 256.0f);
  for (int step = 0; step < 2; ++step) {
    float a = mul32(y, y);
    float b = fma32(-mr, a, 1.0f);
    float c = y * 0.5f;
    y = fma32(c, b, y);
  }
  return std::ldexp(y, -h);
}

const QuantityInfo& quantity_info(int quantity) { return kQuantities[quantity].info; }

void RangeStats::merge(const RangeStats& other) {
  for (int i = 0; i < kQtyCount; ++i) {
    if (other.max_abs[i] > max_abs[i]) max_abs[i] = other.max_abs[i];
    sat_events[i] += other.sat_events[i];
  }
  flags |= other.flags;
}

std::string RangeStats::report() const {
  std::ostringstream out;
  for (int i = 0; i < kQtyCount; ++i) {
    const QuantityDef& def = kQuantities[i];
    out << def.info.name << ": max |value| " << max_abs[i];
    if (i == kQtySearchShift || i == kQtyScaleShift) {
      out << ", stated limit " << def.info.width;
    } else {
      out << " (" << bitlen(uint64_t(max_abs[i])) + (def.is_unsigned ? 0 : 1)
          << " bits), stated " << def.info.width << " bits";
    }
    if (flags & (1u << i)) {
      out << ", EXCEEDED " << sat_events[i] << " times";
    } else if (def.info.saturated) {
      out << ", saturations " << sat_events[i];
    }
    out << "\n";
  }
  return out.str();
}

// ONE JOB
Result run_job(const uint32_t* dict, const uint32_t* pilots, const Job& job, const Tune& tune) {
  Result result;
  Lanes lanes(result.ranges);
  const int rows = job.m;
  const int atoms = job.n;
  const float threshold = float_of(job.threshold);
  const float pivot_threshold = float_of(tune.pivot_threshold);
  const float rho = float_of(tune.stall_ratio);

  std::vector<Cplx> phi(size_t(rows) * atoms);
  for (size_t i = 0; i < phi.size(); ++i) phi[i] = unpack(dict[i]);

  // job start
  std::vector<Cplx> rm(rows);
  for (int m = 0; m < rows; ++m) rm[m] = unpack(pilots[m]);
  int er = -15;
  int sh = 0;

  auto energy_mant = [&]() {
    int64_t sum = 0;
    for (int m = 0; m < rows; ++m) {
      Cplx p = lanes.conj_mul(rm[m], rm[m]);
      sum += p.re;
      lanes.see(kQtyTreeSum, sum);
    }
    return sum;
  };

  auto renormalize = [&](int64_t emant) {
    int length = bitlen(uint64_t(emant));
    int64_t k = length == 0 ? 0 : floor_div2(34 - length);
    if (k > er - kErMin) k = er - kErMin;
    for (int m = 0; m < rows; ++m) {
      if (k >= 0) {
        rm[m].re <<= k;
        rm[m].im <<= k;
        lanes.must_fit(kQtyResidual, rm[m]);
      } else {
        rm[m] = lanes.sat(kQtyResidual, rhu(rm[m], int(-k)));
      }
    }
    er -= int(k);
    result.shifts.push_back(int(k));
    sh = length > 0 ? int(std::max<int64_t>(0, ceil_div2(length + 2 * k) - 3)) : 0;
    lanes.see(kQtySearchShift, sh);
    result.search_shifts.push_back(sh);
  };

  int64_t emant = energy_mant();
  float energy = f32(emant, 2 * er);
  result.energies.push_back(bits_of(energy));

  std::vector<uint8_t> mask(atoms, 0);
  std::vector<std::vector<Cplx>> q;
  std::vector<std::vector<float>> r_re;  // R(j, n) by column n
  std::vector<std::vector<float>> r_im;
  std::vector<float> z_re;
  std::vector<float> z_im;
  std::vector<float> rs_list;
  int support = 0;
  int stop = kStopNone;
  float final_energy = energy;

  if (!(energy > threshold)) {
    stop = kStopEnergy;
  } else {
    renormalize(emant);
  }

  std::vector<Cplx> rb(rows);
  std::vector<Cplx> xi(rows);
  while (stop == kStopNone) {
    // atom search
    ++result.iterations;
    for (int m = 0; m < rows; ++m) {
      Cplx rounded = rhu(rm[m], 2);
      rb[m] = lanes.sat(kQtyBroadcast, rounded);
    }
    int best = -1;
    int64_t best_mag = -1;
    for (int n = 0; n < atoms; ++n) {
      const Cplx* column = &phi[size_t(n) * rows];
      Cplx c;
      for (int m = 0; m < rows; ++m) {
        Cplx p = lanes.conj_mul(column[m], rb[m]);
        c.re += p.re;
        c.im += p.im;
        lanes.see(kQtyCorrelation, c);
      }
      Cplx cs = lanes.sat(kQtyCorrShifted, rhu(c, sh));
      int64_t mag = cs.re * cs.re + cs.im * cs.im;
      lanes.see(kQtyMagnitude, mag);
      if (!mask[n] && mag > best_mag) {
        best_mag = mag;
        best = n;
      }
    }
    if (best < 0) {
      stop = kStopPivotLimit;
      break;
    }

    // column fetch
    const int pos = support;  // zero-based position of the new column
    result.fetched.push_back(best);
    for (int m = 0; m < rows; ++m) {
      Cplx entry = phi[size_t(best) * rows + m];
      xi[m] = lanes.sat(kQtyColumn, Cplx{2 * entry.re, 2 * entry.im});
    }

    // MGS pass
    std::vector<Cplx> c1(pos);
    for (int j = 0; j < pos; ++j) {
      Cplx sum;
      for (int m = 0; m < rows; ++m) {
        Cplx p = lanes.conj_mul(q[j][m], xi[m]);
        sum.re += p.re;
        sum.im += p.im;
      }
      lanes.see(kQtyTreeSum, sum);
      c1[j] = lanes.sat(kQtyCoefficient, rhu(sum, 15));
      for (int m = 0; m < rows; ++m) {
        Cplx t = rhu(lanes.mul(c1[j], q[j][m]), 15);
        xi[m] = lanes.sat(kQtyColumn, Cplx{xi[m].re - t.re, xi[m].im - t.im});
      }
    }

    // reorthogonalization pass
    std::vector<Cplx> c2(pos);
    for (int j = 0; j < pos; ++j) {
      Cplx sum;
      for (int m = 0; m < rows; ++m) {
        Cplx p = lanes.conj_mul(q[j][m], xi[m]);
        sum.re += p.re;
        sum.im += p.im;
      }
      lanes.see(kQtyTreeSum, sum);
      c2[j] = lanes.sat(kQtyCoefficient, rhu(sum, 15));
    }
    if (pos > 0) {
      for (int m = 0; m < rows; ++m) {
        Cplx acc;
        for (int j = 0; j < pos; ++j) {
          Cplx p = lanes.mul(c2[j], q[j][m]);
          acc.re += p.re;
          acc.im += p.im;
          lanes.see(kQtyReorthAcc, acc);
        }
        Cplx t = rhu(acc, 15);
        xi[m] = lanes.sat(kQtyColumn, Cplx{xi[m].re - t.re, xi[m].im - t.im});
      }
    }

    // pivot test
    int64_t norm = 0;
    for (int m = 0; m < rows; ++m) {
      Cplx p = lanes.conj_mul(xi[m], xi[m]);
      norm += p.re;
      lanes.see(kQtyTreeSum, norm);
    }
    float s = f32(norm, -32);
    if (s < pivot_threshold) {
      mask[best] = 1;
      result.rejected.push_back(best);
      ++result.rejects;
      if (result.rejects > tune.reject_limit) {
        stop = kStopPivotLimit;
        break;
      }
      continue;
    }
    float rs = rsqrt32(s);

    // Q column
    uint32_t rs_bits = bits_of(rs);
    int rs_exp = int((rs_bits >> 23) & 0xFF) - 127;
    int64_t rsm = rhu(int64_t((rs_bits & 0x7FFFFFu) | 0x800000u), 7);
    if (rsm == (int64_t(1) << 17)) {
      rsm = int64_t(1) << 16;
      ++rs_exp;
    }
    int t = 17 - rs_exp;
    lanes.see(kQtyScaleShift, t);
    std::vector<Cplx> qn(rows);
    for (int m = 0; m < rows; ++m) {
      Cplx scaled{xi[m].re * rsm, xi[m].im * rsm};
      lanes.see(kQtyProduct, scaled);
      qn[m] = lanes.sat(kQtyQEntry, rhu(scaled, t));
    }

    // z and residual update
    Cplx zsum;
    for (int m = 0; m < rows; ++m) {
      Cplx p = lanes.conj_mul(qn[m], rm[m]);
      zsum.re += p.re;
      zsum.im += p.im;
    }
    lanes.see(kQtyTreeSum, zsum);
    Cplx zc = lanes.sat(kQtyCoefficient, rhu(zsum, 15));
    for (int m = 0; m < rows; ++m) {
      Cplx t2 = rhu(lanes.mul(zc, qn[m]), 15);
      rm[m] = lanes.sat(kQtyResidual, Cplx{rm[m].re - t2.re, rm[m].im - t2.im});
    }

    // keep the column in the Q store even if the atom is dropped below
    q.push_back(qn);
    std::vector<float> column_re(pos), column_im(pos);
    for (int j = 0; j < pos; ++j) {
      column_re[j] = f32(c1[j].re + c2[j].re, -16);
      column_im[j] = f32(c1[j].im + c2[j].im, -16);
    }
    r_re.push_back(column_re);
    r_im.push_back(column_im);
    z_re.push_back(f32(zc.re, er));
    z_im.push_back(f32(zc.im, er));
    rs_list.push_back(rs);

    // energy and stop tests
    emant = energy_mant();
    float next = f32(emant, 2 * er);
    result.energies.push_back(bits_of(next));
    if (next > energy) {
      stop = kStopStalled;
      result.dropped = best;
      final_energy = energy;
      break;
    }
    support = pos + 1;
    result.atoms.push_back(best);
    mask[best] = 1;
    final_energy = next;
    if (!(next > threshold)) {
      stop = kStopEnergy;
    } else if (support == job.k) {
      stop = kStopKReached;
    } else if (next >= fma32(-rho, energy, energy)) {
      stop = kStopStalled;
    } else {
      energy = next;
      renormalize(emant);
    }
  }

  // back substitution
  std::vector<float> acc_re(z_re.begin(), z_re.begin() + support);
  std::vector<float> acc_im(z_im.begin(), z_im.begin() + support);
  std::vector<float> x_re(support), x_im(support);
  for (int k = support - 1; k >= 0; --k) {
    x_re[k] = mul32(acc_re[k], rs_list[k]);
    x_im[k] = mul32(acc_im[k], rs_list[k]);
    for (int i = 0; i < k; ++i) {
      float rre = r_re[k][i];
      float rim = r_im[k][i];
      acc_re[i] = fma32(-rre, x_re[k], acc_re[i]);
      acc_re[i] = fma32(rim, x_im[k], acc_re[i]);
      acc_im[i] = fma32(-rre, x_im[k], acc_im[i]);
      acc_im[i] = fma32(-rim, x_re[k], acc_im[i]);
    }
  }

  result.stop = stop;
  result.support = support;
  result.energy = bits_of(final_energy);
  for (int k = 0; k < support; ++k) {
    result.coef_re.push_back(bits_of(x_re[k]));
    result.coef_im.push_back(bits_of(x_im[k]));
  }
  for (const auto& column : q) {
    std::vector<int32_t> re(rows), im(rows);
    for (int m = 0; m < rows; ++m) {
      re[m] = int32_t(column[m].re);
      im[m] = int32_t(column[m].im);
    }
    result.q_re.push_back(re);
    result.q_im.push_back(im);
  }
  return result;
}

// INVARIANTS
bool q_bound_applies(const Tune& tune) {
  return float_of(tune.pivot_threshold) >= float_of(kQBoundPivot);
}

std::vector<std::string> check_invariants(const Result& result, const Job& job,
                                          const Tune& tune) {
  std::vector<std::string> faults;
  auto fault = [&](const std::string& text) { faults.push_back(text); };

  // atoms distinct and never masked
  std::vector<uint8_t> seen(size_t(std::max(job.n, 1)), 0);
  for (int atom : result.fetched) {
    if (atom < 0 || atom >= job.n) {
      fault("fetched atom " + std::to_string(atom) + " outside the dictionary");
      continue;
    }
    if (seen[atom]) fault("atom " + std::to_string(atom) + " fetched twice");
    seen[atom] = 1;
  }
  if (int(result.atoms.size()) != result.support) fault("support list length differs from S");
  for (size_t i = 0; i < result.atoms.size(); ++i) {
    const int atom = result.atoms[i];
    if (atom < 0 || atom >= job.n || !seen[atom]) {
      fault("support atom " + std::to_string(atom) + " never went through a column fetch");
      continue;
    }
    for (size_t j = 0; j < i; ++j) {
      if (result.atoms[j] == atom) fault("atom " + std::to_string(atom) + " selected twice");
    }
    for (int rejected : result.rejected) {
      if (rejected == atom) fault("atom " + std::to_string(atom) + " selected after rejection");
    }
    if (atom == result.dropped) fault("dropped atom " + std::to_string(atom) + " kept");
  }
  if (int(result.rejected.size()) != result.rejects) fault("rejection list length differs");

  // energy never rises
  const size_t kept = size_t(result.support) + 1;
  const size_t computed = kept + (result.dropped >= 0 ? 1 : 0);
  if (result.energies.size() != computed) {
    fault("energy list holds " + std::to_string(result.energies.size()) + " values, expected " +
          std::to_string(computed));
  } else {
    for (size_t i = 0; i < kept; ++i) {
      const float e = float_of(result.energies[i]);
      if (!(e >= 0.0f) || std::isinf(e)) fault("energy E(" + std::to_string(i) + ") not finite");
      if (i > 0 && e > float_of(result.energies[i - 1])) {
        fault("energy rose at iteration " + std::to_string(i));
      }
    }
    if (result.energy != result.energies[kept - 1]) fault("final energy is not the last kept");
    if (result.dropped >= 0 &&
        !(float_of(result.energies.back()) > float_of(result.energies[kept - 1]))) {
      fault("atom dropped without a rise in energy");
    }
  }

  // Q orthonormal
  if (result.q_re.size() != size_t(result.support) + (result.dropped >= 0 ? 1 : 0)) {
    fault("Q holds " + std::to_string(result.q_re.size()) + " columns for support " +
          std::to_string(result.support));
  }
  if (q_bound_applies(tune)) {
    const __int128 one = __int128(1) << 30;
    const __int128 limit = __int128(1) << (2 * (30 + kQBoundLog2));
    const size_t columns = result.q_re.size();
    for (size_t i = 0; i < columns; ++i) {
      for (size_t j = i; j < columns; ++j) {
        int64_t re = 0;
        int64_t im = 0;
        for (int m = 0; m < job.m; ++m) {
          re += int64_t(result.q_re[i][m]) * result.q_re[j][m] +
                int64_t(result.q_im[i][m]) * result.q_im[j][m];
          im += int64_t(result.q_re[i][m]) * result.q_im[j][m] -
                int64_t(result.q_im[i][m]) * result.q_re[j][m];
        }
        const __int128 dre = __int128(re) - (i == j ? one : 0);
        const __int128 dim = im;
        if (dre * dre + dim * dim > limit) {
          std::ostringstream text;
          text << "Q columns " << i << " and " << j << " off orthonormal by "
               << std::sqrt(double(dre * dre + dim * dim)) / double(one)
               << ", bound 2^" << kQBoundLog2;
          fault(text.str());
        }
      }
    }
  }
  return faults;
}

// DESCRIPTOR CHECK
int check_descriptor(const BuildLimits& limits, const SlotInfo& slot, const uint32_t words[9]) {
  const int m = int(words[1] & 0xFFFFu);
  const int n = int(words[1] >> 16);
  const int k = int(words[2] & 0xFFu);
  const uint32_t reserved = words[2] >> 9;
  const uint32_t dict_id = words[3];
  const uint32_t threshold = words[8];

  auto address_bad = [](uint32_t low, uint32_t high) {
    return (low & 0xFu) != 0 || high > 0xFFFFu;
  };
  bool threshold_bad = ((threshold >> 23) & 0xFFu) == 0xFFu ||
                       ((threshold & 0x80000000u) != 0 && (threshold & 0x7FFFFFFFu) != 0);

  bool invalid = m < 1 || m > limits.m_max || n < 1 || n > limits.n_max ||
                 int64_t(m) * n > kSlotEntries || k < 1 || k > limits.k_max || k > m || k > n ||
                 reserved != 0 || address_bad(words[4], words[5]) ||
                 address_bad(words[6], words[7]) || threshold_bad;
  if (invalid) return kStatusDescInvalid;
  if (slot.state != kSlotValid) return kStatusDictNotReady;
  if (slot.m != m || slot.n != n || slot.dict_id != dict_id) return kStatusDictMismatch;
  return kStatusOk;
}

uint32_t dict_crc(const uint32_t* words, size_t count) {
  uLong crc = crc32(0L, Z_NULL, 0);
  unsigned char bytes[4];
  for (size_t i = 0; i < count; ++i) {
    for (int b = 0; b < 4; ++b) bytes[b] = (unsigned char)(words[i] >> (8 * b));
    crc = crc32(crc, bytes, 4);
  }
  return uint32_t(crc);
}

}  // namespace omp
