// Baseline-free optimal-filter coefficients for the bench's pulse shape and white noise.
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "model.h"

namespace dky {

class AdcBank;

// PULSE SHAPE
// The bench gives its shape only at whole crossings of age (crossings since the pulse
// start, peak 1.0 at age 1). Between them we take the cubic Hermite curve through those
// samples, with the central difference as slope at every age from 0 on and a slope of 0
// before, so a pulse of sub-crossing phase has one defined shape and g' its slope.
class PulseShape {
 public:
  explicit PulseShape(const AdcBank& adc);
  double value(double age) const;
  double slope(double age) const;

 private:
  std::vector<double> samples_;  // by whole age from 0
  double sample(int age) const;
  double tangent(int age) const;
};

// COEFFICIENTS
// For a window of W crossings starting off crossings before t0, fitted to a pulse whose
// peak sample falls on t0. The noise of the bench is white, so R is sigma^2 times the
// identity and the weights do not depend on sigma.
struct OfDesign {
  int window = 0, offset = 0;
  std::vector<double> g, slope;  // pulse and slope at the window crossings
  std::vector<double> a, b;      // weights before quantization
  double gain_a = 0, gain_b = 0; // sum of squares of a and b
};

struct OfSet {
  std::array<int16_t, 8> a{}, b{};  // raw S3.12, unused entries 0
};

constexpr double OF_ONE = 4096;  // raw value of 1.0

OfDesign of_design(const PulseShape& shape, int window, int offset);
OfSet of_quantize(const OfDesign& design);  // rounded, then each sum made exactly 0
bool of_fits(const OfDesign& design);       // every rounded weight within S3.12
void of_put(OfTable& table, int set, const OfSet& values);

// Every set made for the bench's pulse at one window, set 0 for every channel
OfTable of_bench_table(const AdcBank& adc, int window, int offset);

// Variances of A and F per unit noise variance by projection: one over the squared norm of
// the part of g (or g') that the other two fitted columns do not explain
double of_projected_gain(const std::vector<double>& column, const std::vector<double>& other);

}  // namespace dky
