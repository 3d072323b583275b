#include "of_coef.h"

#include <cmath>
#include <stdexcept>
#include <string>

#include "harness.h"

namespace dky {

// PULSE SHAPE
PulseShape::PulseShape(const AdcBank& adc) {
  for (int age = 0; age <= 240; age++) samples_.push_back(adc.shape(age));
}

double PulseShape::sample(int age) const {
  if (age < 0) return 0;
  if (age >= int(samples_.size())) return 0;
  return samples_[size_t(age)];
}

double PulseShape::tangent(int age) const {
  if (age < 0) return 0;
  return (sample(age + 1) - sample(age - 1)) / 2;
}

double PulseShape::value(double age) const {
  const int knot = int(std::floor(age));
  const double u = age - knot;
  const double h00 = (1 + 2 * u) * (1 - u) * (1 - u), h10 = u * (1 - u) * (1 - u);
  const double h01 = u * u * (3 - 2 * u), h11 = u * u * (u - 1);
  return h00 * sample(knot) + h10 * tangent(knot) + h01 * sample(knot + 1) + h11 * tangent(knot + 1);
}

double PulseShape::slope(double age) const {
  const int knot = int(std::floor(age));
  const double u = age - knot;
  const double d00 = 6 * u * u - 6 * u, d10 = 3 * u * u - 4 * u + 1;
  const double d01 = 6 * u - 6 * u * u, d11 = 3 * u * u - 2 * u;
  return d00 * sample(knot) + d10 * tangent(knot) + d01 * sample(knot + 1) + d11 * tangent(knot + 1);
}

// SMALL DENSE SOLVE
// Gaussian elimination with partial pivoting, in place, for one right-hand side
namespace {
std::vector<double> solve(std::vector<std::vector<double>> m, std::vector<double> v) {
  const size_t n = v.size();
  for (size_t col = 0; col < n; col++) {
    size_t pivot = col;
    for (size_t row = col + 1; row < n; row++)
      if (std::fabs(m[row][col]) > std::fabs(m[pivot][col])) pivot = row;
    if (std::fabs(m[pivot][col]) < 1e-12) throw Failure("optimal filter: singular constraint matrix");
    std::swap(m[col], m[pivot]);
    std::swap(v[col], v[pivot]);
    for (size_t row = col + 1; row < n; row++) {
      const double factor = m[row][col] / m[col][col];
      for (size_t k = col; k < n; k++) m[row][k] -= factor * m[col][k];
      v[row] -= factor * v[col];
    }
  }
  std::vector<double> x(n);
  for (size_t row = n; row-- > 0;) {
    double sum = v[row];
    for (size_t k = row + 1; k < n; k++) sum -= m[row][k] * x[k];
    x[row] = sum / m[row][row];
  }
  return x;
}

double dot(const std::vector<double>& x, const std::vector<double>& y) {
  double sum = 0;
  for (size_t i = 0; i < x.size(); i++) sum += x[i] * y[i];
  return sum;
}
}  // namespace

// COEFFICIENTS
// Minimizing w^T w under C^T w = e with Lagrange multipliers gives w = C y with
// (C^T C) y = e, for the columns C = [g, g', 1]
OfDesign of_design(const PulseShape& shape, int window, int offset) {
  if (window < 3 || window > 8 || offset < 0 || offset >= window)
    throw Failure("optimal filter: no baseline-free set for W = " + std::to_string(window) + ", off = " +
                  std::to_string(offset));
  OfDesign design;
  design.window = window;
  design.offset = offset;
  for (int i = 0; i < window; i++) {
    const double age = double(i - offset + 1);
    design.g.push_back(shape.value(age));
    design.slope.push_back(shape.slope(age));
  }
  const std::vector<std::vector<double>> columns = {design.g, design.slope, std::vector<double>(size_t(window), 1)};
  std::vector<std::vector<double>> gram(3, std::vector<double>(3));
  for (size_t r = 0; r < 3; r++)
    for (size_t c = 0; c < 3; c++) gram[r][c] = dot(columns[r], columns[c]);

  auto weights = [&](const std::vector<double>& target) {
    const std::vector<double> y = solve(gram, target);
    std::vector<double> w(size_t(window), 0);
    for (size_t c = 0; c < 3; c++)
      for (size_t i = 0; i < w.size(); i++) w[i] += y[c] * columns[c][i];
    return w;
  };
  design.a = weights({1, 0, 0});
  design.b = weights({0, -1, 0});
  design.gain_a = dot(design.a, design.a);
  design.gain_b = dot(design.b, design.b);
  return design;
}

double of_projected_gain(const std::vector<double>& column, const std::vector<double>& other) {
  // Orthonormal basis of the constant column and the other column, then the residual
  const size_t n = column.size();
  std::vector<double> unit(n, 1 / std::sqrt(double(n)));
  std::vector<double> second = other;
  const double along = dot(second, unit);
  for (size_t i = 0; i < n; i++) second[i] -= along * unit[i];
  const double norm = std::sqrt(dot(second, second));
  for (double& value : second) value /= norm;
  std::vector<double> residual = column;
  const double on_unit = dot(column, unit), on_second = dot(column, second);
  for (size_t i = 0; i < n; i++) residual[i] -= on_unit * unit[i] + on_second * second[i];
  return 1 / dot(residual, residual);
}

// QUANTIZATION
// Rounded to S3.12, then the sum is walked to 0 one LSB at a time, each time on the
// coefficient whose rounding moved it furthest in the direction of the sum
OfSet of_quantize(const OfDesign& design) {
  OfSet set;
  auto quantize = [&](const std::vector<double>& exact, std::array<int16_t, 8>& raw) {
    std::vector<long> value(exact.size());
    long sum = 0;
    for (size_t i = 0; i < exact.size(); i++) {
      value[i] = std::lround(exact[i] * OF_ONE);
      sum += value[i];
    }
    while (sum != 0) {
      const long step = sum > 0 ? 1 : -1;
      size_t pick = 0;
      for (size_t i = 1; i < exact.size(); i++)
        if (step * (double(value[i]) - exact[i] * OF_ONE) > step * (double(value[pick]) - exact[pick] * OF_ONE)) pick = i;
      value[pick] -= step;
      sum -= step;
    }
    for (size_t i = 0; i < exact.size(); i++) {
      if (value[i] < -32768 || value[i] > 32767)
        throw Failure("optimal filter: coefficient " + std::to_string(exact[i]) + " outside S3.12");
      raw[i] = int16_t(value[i]);
    }
  };
  quantize(design.a, set.a);
  quantize(design.b, set.b);
  return set;
}

bool of_fits(const OfDesign& design) {
  for (const auto* weights : {&design.a, &design.b})
    for (double value : *weights)
      if (std::lround(value * OF_ONE) < -32767 || std::lround(value * OF_ONE) > 32766) return false;
  return true;
}

void of_put(OfTable& table, int set, const OfSet& values) {
  for (int i = 0; i < 8; i++) {
    table.a[set][i] = values.a[size_t(i)];
    table.b[set][i] = values.b[size_t(i)];
  }
}

OfTable of_bench_table(const AdcBank& adc, int window, int offset) {
  const OfSet values = of_quantize(of_design(PulseShape(adc), window, offset));
  OfTable table;
  for (int s = 0; s < 4; s++) of_put(table, s, values);
  return table;
}

}  // namespace dky
