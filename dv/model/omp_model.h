#ifndef OMP_MODEL_H
#define OMP_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

namespace omp {

// STATUS AND STOP CODES
enum Status : int {
  kStatusOk = 0x00,
  kStatusDescInvalid = 0x01,
  kStatusDictNotReady = 0x02,
  kStatusDictMismatch = 0x03
};

enum Stop : int {
  kStopNone = 0,
  kStopKReached = 1,
  kStopEnergy = 2,
  kStopStalled = 3,
  kStopPivotLimit = 4
};

enum SlotState : int { kSlotEmpty = 0, kSlotLoading = 1, kSlotValid = 2, kSlotFailed = 3 };

constexpr int kSlotEntries = 131072;
constexpr int kErMin = -60;

// BINARY32 HELPERS
uint32_t bits_of(float x);
float float_of(uint32_t bits);
float fma32(float a, float b, float c);
float mul32(float a, float b);
float f32(int64_t v, int e);
float rsqrt32(float s);

// LANE INTEGER RANGES
// Each tracked quantity keeps the widest signed value seen. A quantity with a stated width
// that is not saturated by the spec raises a flag bit when it exceeds that width.
enum Quantity : int {
  kQtyResidual,     // rm after every update, 18
  kQtyBroadcast,    // rb before saturation, 16
  kQtyCorrelation,  // c(n) and its running row sums, 40
  kQtyCorrShifted,  // cs before saturation, 18
  kQtyMagnitude,    // mag, 36
  kQtyColumn,       // xi before saturation, 18
  kQtyTreeSum,      // P, P2, Z, S, Emant, 48
  kQtyCoefficient,  // c1, c2, zc before saturation, 18
  kQtyReorthAcc,    // A(m), 40
  kQtyProduct,      // one complex product component, 37
  kQtyQEntry,       // q before saturation, 16
  kQtySearchShift,  // sh, 5 bits unsigned
  kQtyScaleShift,   // t, 1 to 23 stated
  kQtyCount
};

struct QuantityInfo {
  const char* name;
  int width;       // stated signed width, or the largest value for the shifts
  bool saturated;  // the spec clamps it, so exceeding is a saturation event, not a fault
};

const QuantityInfo& quantity_info(int quantity);

struct RangeStats {
  int64_t max_abs[kQtyCount] = {};
  int64_t sat_events[kQtyCount] = {};
  uint32_t flags = 0;  // bit q: quantity q exceeded its stated width
  void merge(const RangeStats& other);
  std::string report() const;
};

// JOB INPUTS AND RESULT
struct Tune {
  uint32_t pivot_threshold = 0x3A800000u;  // 2^-10
  int reject_limit = 4;
  uint32_t stall_ratio = 0;
};

struct Job {
  int m = 0;
  int n = 0;
  int k = 0;
  uint32_t threshold = 0;
};

struct Result {
  int stop = kStopNone;
  int support = 0;
  int iterations = 0;
  int rejects = 0;
  uint32_t energy = 0;
  std::vector<int> atoms;
  std::vector<uint32_t> coef_re;
  std::vector<uint32_t> coef_im;
  std::vector<std::vector<int32_t>> q_re;  // q(j, m) of every accepted column, 16-bit
  std::vector<std::vector<int32_t>> q_im;
  std::vector<uint32_t> energies;  // E(0), E(1), ... as computed
  std::vector<int> fetched;        // every column fetch, in order
  std::vector<int> rejected;       // atoms masked by the pivot test
  int dropped = -1;                // atom dropped because its energy rose
  std::vector<int> shifts;         // k of every renormalization, in order
  std::vector<int> search_shifts;  // sh of every renormalization
  RangeStats ranges;
};

// dict holds entry (m, n) at n*M + m, pilots hold M words, I in bits 15:0 and Q in 31:16
Result run_job(const uint32_t* dict, const uint32_t* pilots, const Job& job, const Tune& tune);

// INVARIANTS
// |q(i)^H q(j) - delta(i,j)| <= 2^-9 holds while the pivot threshold is at least 2^-10.
constexpr uint32_t kQBoundPivot = 0x3A800000u;
constexpr int kQBoundLog2 = -9;

std::vector<std::string> check_invariants(const Result& result, const Job& job,
                                          const Tune& tune);
bool q_bound_applies(const Tune& tune);

// DESCRIPTOR CHECK
struct BuildLimits {
  int lanes = 128;
  int k_max = 32;
  int m_max = 256;
  int n_max = 1024;
};

struct SlotInfo {
  int state = kSlotEmpty;
  int m = 0;
  int n = 0;
  uint32_t dict_id = 0;
};

int check_descriptor(const BuildLimits& limits, const SlotInfo& slot, const uint32_t words[9]);

uint32_t dict_crc(const uint32_t* words, size_t count);

}  // namespace omp

#endif
