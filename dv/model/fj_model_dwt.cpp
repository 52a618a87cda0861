// Reversible 5/3 and fixed-point irreversible 9/7 lifting DWT
#include "fj_model_dwt.h"

#include <stdexcept>
#include <utility>

namespace fj::model {

namespace {

// Two samples of extension on each side cover both 5/3 lifting steps.
constexpr int64_t kMargin = 2;

bool is_odd(int64_t coordinate) {
  return (coordinate & 1) != 0;
}

// Periodic symmetric extension: position k of a count-long signal, reflected about
// its first and last samples
int64_t reflect(int64_t k, int64_t count) {
  const int64_t period = 2 * (count - 1);
  k %= period;
  if (k < 0) k += period;
  return k >= count ? period - k : k;
}

int32_t floor_shift(int64_t value, int shift) {
  return static_cast<int32_t>(floor_div(value, int64_t{1} << shift));
}

// Extended copy of a strided signal over [start - kMargin, start + count + kMargin)
void extend(const int32_t* values, int64_t count, int64_t stride, std::vector<int32_t>& extended) {
  extended.resize(static_cast<size_t>(count + 2 * kMargin));
  for (int64_t k = 0; k < count; ++k) extended[static_cast<size_t>(k + kMargin)] = values[k * stride];
  for (int64_t k = 1; k <= kMargin; ++k) {
    extended[static_cast<size_t>(kMargin - k)] = values[reflect(-k, count) * stride];
    extended[static_cast<size_t>(count + kMargin + k - 1)] = values[reflect(count + k - 1, count) * stride];
  }
}

}  // namespace

void forward_53_1d(int32_t* values, int64_t count, int64_t stride, int64_t start) {
  if (count <= 0) return;

  // one sample: kept at an even coordinate, doubled at an odd one
  if (count == 1) {
    if (is_odd(start)) values[0] *= 2;
    return;
  }

  thread_local std::vector<int32_t> x;
  thread_local std::vector<int32_t> y;
  extend(values, count, stride, x);
  y.assign(x.size(), 0);
  auto at = [&](int64_t i) { return static_cast<size_t>(i - start + kMargin); };

  // predict: highpass at odd coordinates
  for (int64_t i = start - 1; i < start + count + 1; ++i) {
    if (is_odd(i)) y[at(i)] = x[at(i)] - floor_shift(int64_t{x[at(i - 1)]} + x[at(i + 1)], 1);
  }

  // update: lowpass at even coordinates
  for (int64_t i = start; i < start + count; ++i) {
    if (!is_odd(i)) y[at(i)] = x[at(i)] + floor_shift(int64_t{y[at(i - 1)]} + y[at(i + 1)] + 2, 2);
  }

  for (int64_t k = 0; k < count; ++k) values[k * stride] = y[static_cast<size_t>(k + kMargin)];
}

void inverse_53_1d(int32_t* values, int64_t count, int64_t stride, int64_t start) {
  if (count <= 0) return;

  if (count == 1) {
    if (is_odd(start)) values[0] /= 2;
    return;
  }

  thread_local std::vector<int32_t> x;
  thread_local std::vector<int32_t> y;
  extend(values, count, stride, y);
  x.assign(y.size(), 0);
  auto at = [&](int64_t i) { return static_cast<size_t>(i - start + kMargin); };

  // undo update at even coordinates
  for (int64_t i = start - 1; i < start + count + 1; ++i) {
    if (!is_odd(i)) x[at(i)] = y[at(i)] - floor_shift(int64_t{y[at(i - 1)]} + y[at(i + 1)] + 2, 2);
  }

  // undo predict at odd coordinates
  for (int64_t i = start; i < start + count; ++i) {
    if (is_odd(i)) x[at(i)] = y[at(i)] + floor_shift(int64_t{x[at(i - 1)]} + x[at(i + 1)], 1);
  }

  for (int64_t k = 0; k < count; ++k) values[k * stride] = x[static_cast<size_t>(k + kMargin)];
}

Rect band_area(const Rect& level_area, Band band) {
  const int64_t xob = (band == Band::HL || band == Band::HH) ? 1 : 0;
  const int64_t yob = (band == Band::LH || band == Band::HH) ? 1 : 0;
  return Rect{ceil_div(level_area.x0 - xob, 2), ceil_div(level_area.y0 - yob, 2),
              ceil_div(level_area.x1 - xob, 2), ceil_div(level_area.y1 - yob, 2)};
}

namespace {

Band band_of(int64_t x, int64_t y) {
  if (!is_odd(x)) return is_odd(y) ? Band::LH : Band::LL;
  return is_odd(y) ? Band::HH : Band::HL;
}

using Lift1d = void (*)(int32_t*, int64_t, int64_t, int64_t);

Decomposition forward_2d(const SampleArray& tile_component, int levels, Lift1d lift) {
  if (levels < 0 || levels > 5) throw std::invalid_argument("levels must be 0 to 5");

  Decomposition result;
  result.levels = levels;
  result.tile_component = tile_component.area;

  // detail bands by level, level 1 first
  std::vector<std::vector<SubbandCoefficients>> details;
  SampleArray current = tile_component;

  for (int level = 1; level <= levels; ++level) {
    const Rect area = current.area;
    const int64_t width = area.width();
    const int64_t height = area.height();

    // VER_SD on every column, then HOR_SD on every row, as the standard's 2D_SD.
    // The inverse (2D_SR) runs rows first, so this order is what makes the
    // reversible path lossless.
    if (width > 0 && height > 0) {
      for (int64_t column = 0; column < width; ++column) {
        lift(current.values.data() + column, height, width, area.y0);
      }
      for (int64_t row = 0; row < height; ++row) {
        lift(current.values.data() + row * width, width, 1, area.x0);
      }
    }

    // deinterleave
    SampleArray bands[4] = {SampleArray(band_area(area, Band::LL)), SampleArray(band_area(area, Band::HL)),
                            SampleArray(band_area(area, Band::LH)), SampleArray(band_area(area, Band::HH))};
    for (int64_t y = area.y0; y < area.y1; ++y) {
      for (int64_t x = area.x0; x < area.x1; ++x) {
        bands[static_cast<int>(band_of(x, y))].at(floor_div(x, 2), floor_div(y, 2)) = current.at(x, y);
      }
    }

    std::vector<SubbandCoefficients> level_bands;
    for (Band band : {Band::HL, Band::LH, Band::HH}) {
      SubbandCoefficients subband;
      subband.band = band;
      subband.level = level;
      subband.resolution = levels - level + 1;
      subband.values = std::move(bands[static_cast<int>(band)]);
      level_bands.push_back(std::move(subband));
    }
    details.push_back(std::move(level_bands));
    current = std::move(bands[static_cast<int>(Band::LL)]);
  }

  SubbandCoefficients lowest;
  lowest.band = Band::LL;
  lowest.level = levels;
  lowest.resolution = 0;
  lowest.values = std::move(current);
  result.subbands.push_back(std::move(lowest));
  for (int level = levels; level >= 1; --level) {
    for (SubbandCoefficients& subband : details[static_cast<size_t>(level - 1)]) {
      result.subbands.push_back(std::move(subband));
    }
  }
  return result;
}

}  // namespace

Decomposition forward_53(const SampleArray& tile_component, int levels) {
  return forward_2d(tile_component, levels, forward_53_1d);
}

SampleArray inverse_53(const Decomposition& decomposition) {
  const int levels = decomposition.levels;
  if (decomposition.subbands.size() != static_cast<size_t>(1 + 3 * levels)) {
    throw std::invalid_argument("decomposition has the wrong number of subbands");
  }

  SampleArray current = decomposition.subbands[0].values;
  for (int level = levels; level >= 1; --level) {
    const int64_t scale = int64_t{1} << (level - 1);
    const Rect& tile_component = decomposition.tile_component;
    const Rect area{ceil_div(tile_component.x0, scale), ceil_div(tile_component.y0, scale),
                    ceil_div(tile_component.x1, scale), ceil_div(tile_component.y1, scale)};

    // 2D_INTERLEAVE
    const size_t first = 1 + 3 * static_cast<size_t>(levels - level);
    const SampleArray* bands[4] = {&current, &decomposition.subbands[first].values,
                                   &decomposition.subbands[first + 1].values,
                                   &decomposition.subbands[first + 2].values};
    for (int b = 0; b < 4; ++b) {
      if (!(bands[b]->area == band_area(area, static_cast<Band>(b)))) {
        throw std::invalid_argument("subband area does not match the tile-component");
      }
    }
    SampleArray interleaved(area);
    for (int64_t y = area.y0; y < area.y1; ++y) {
      for (int64_t x = area.x0; x < area.x1; ++x) {
        interleaved.at(x, y) = bands[static_cast<int>(band_of(x, y))]->at(floor_div(x, 2), floor_div(y, 2));
      }
    }

    // HOR_SR, then VER_SR
    const int64_t width = area.width();
    const int64_t height = area.height();
    if (width > 0 && height > 0) {
      for (int64_t row = 0; row < height; ++row) {
        inverse_53_1d(interleaved.values.data() + row * width, width, 1, area.x0);
      }
      for (int64_t column = 0; column < width; ++column) {
        inverse_53_1d(interleaved.values.data() + column, height, width, area.y0);
      }
    }
    current = std::move(interleaved);
  }
  return current;
}

int32_t saturate(int64_t value, int bits) {
  const int64_t high = (int64_t{1} << (bits - 1)) - 1;
  const int64_t low = -(int64_t{1} << (bits - 1));
  return static_cast<int32_t>(value > high ? high : value < low ? low : value);
}

int32_t round_97_coefficient(int32_t word) {
  return saturate(floor_div(int64_t{word} + 8, 16), kCoefficientBits);
}

namespace {

// 9/7 saturations of the current forward_97 call
thread_local int64_t saturations = 0;

int32_t saturate_counted(int64_t value, int bits) {
  const int32_t result = saturate(value, bits);
  saturations += result != value;
  return result;
}

// Product rounded half up to the 22-bit grid
int64_t lift_product(int64_t value, int32_t constant) {
  return floor_div(value * constant + (int64_t{1} << (kLiftFractionBits - 1)), int64_t{1} << kLiftFractionBits);
}

// Lifting targets of one parity; a neighbour beyond either end is replaced by the other
template <typename Value, typename Step>
void lift_parity(std::vector<Value>& x, int64_t start, bool odd, Step step) {
  const int64_t count = static_cast<int64_t>(x.size());
  for (int64_t k = 0; k < count; ++k) {
    if (is_odd(start + k) != odd) continue;
    const Value previous = k > 0 ? x[static_cast<size_t>(k - 1)] : x[static_cast<size_t>(k + 1)];
    const Value next = k + 1 < count ? x[static_cast<size_t>(k + 1)] : x[static_cast<size_t>(k - 1)];
    x[static_cast<size_t>(k)] = step(x[static_cast<size_t>(k)], previous, next);
  }
}

constexpr double kRealAlpha = -1.586134342059924;
constexpr double kRealBeta = -0.052980118572961;
constexpr double kRealGamma = 0.882911075530934;
constexpr double kRealDelta = 0.443506852043971;
constexpr double kRealK = 1.230174104914001;

}  // namespace

void forward_97_1d(int32_t* values, int64_t count, int64_t stride, int64_t start) {
  if (count <= 0) return;
  if (count == 1) {
    if (is_odd(start)) values[0] = saturate_counted(2 * int64_t{values[0]}, kLiftWordBits);
    return;
  }

  thread_local std::vector<int64_t> x;
  x.resize(static_cast<size_t>(count));
  for (int64_t k = 0; k < count; ++k) x[static_cast<size_t>(k)] = values[k * stride];

  for (const auto& [odd, constant] : {std::pair<bool, int32_t>{true, kLiftAlpha}, {false, kLiftBeta},
                                      {true, kLiftGamma}, {false, kLiftDelta}}) {
    const int32_t c = constant;
    lift_parity(x, start, odd, [c](int64_t target, int64_t previous, int64_t next) -> int64_t {
      return saturate_counted(target + lift_product(previous + next, c), kLiftWordBits);
    });
  }

  // highpass times K, lowpass times 1/K
  for (int64_t k = 0; k < count; ++k) {
    const int32_t scale = is_odd(start + k) ? kLiftHighScale : kLiftLowScale;
    values[k * stride] = saturate_counted(lift_product(x[static_cast<size_t>(k)], scale), kLiftWordBits);
  }
}

Decomposition forward_97(const SampleArray& tile_component, int levels) {
  saturations = 0;
  Decomposition result = forward_2d(tile_component, levels, forward_97_1d);
  for (SubbandCoefficients& subband : result.subbands) {
    for (int32_t& value : subband.values.values)
      value = saturate_counted(floor_div(int64_t{value} + 8, 16), kCoefficientBits);
  }
  result.saturated = saturations;
  return result;
}

void forward_97_real_1d(double* values, int64_t count, int64_t stride, int64_t start) {
  if (count <= 0) return;
  if (count == 1) {
    if (is_odd(start)) values[0] *= 2.0;
    return;
  }

  thread_local std::vector<double> x;
  x.resize(static_cast<size_t>(count));
  for (int64_t k = 0; k < count; ++k) x[static_cast<size_t>(k)] = values[k * stride];
  for (const auto& [odd, c] : {std::pair<bool, double>{true, kRealAlpha}, {false, kRealBeta}, {true, kRealGamma},
                               {false, kRealDelta}}) {
    const double constant = c;
    lift_parity(x, start, odd,
                [constant](double target, double previous, double next) { return target + constant * (previous + next); });
  }
  for (int64_t k = 0; k < count; ++k) {
    const double value = x[static_cast<size_t>(k)];
    values[k * stride] = is_odd(start + k) ? value * kRealK : value / kRealK;
  }
}

void inverse_97_real_1d(double* values, int64_t count, int64_t stride, int64_t start) {
  if (count <= 0) return;
  if (count == 1) {
    if (is_odd(start)) values[0] /= 2.0;
    return;
  }

  thread_local std::vector<double> x;
  x.resize(static_cast<size_t>(count));
  for (int64_t k = 0; k < count; ++k) {
    const double value = values[k * stride];
    x[static_cast<size_t>(k)] = is_odd(start + k) ? value / kRealK : value * kRealK;
  }
  for (const auto& [odd, c] : {std::pair<bool, double>{false, kRealDelta}, {true, kRealGamma}, {false, kRealBeta},
                               {true, kRealAlpha}}) {
    const double constant = c;
    lift_parity(x, start, odd,
                [constant](double target, double previous, double next) { return target - constant * (previous + next); });
  }
  for (int64_t k = 0; k < count; ++k) values[k * stride] = x[static_cast<size_t>(k)];
}

std::vector<RealSubband> forward_97_real(const RealArray& tile_component, int levels) {
  if (levels < 0 || levels > 5) throw std::invalid_argument("levels must be 0 to 5");
  RealArray current = tile_component;
  std::vector<std::vector<RealSubband>> details;
  for (int level = 1; level <= levels; ++level) {
    const Rect area = current.area;
    const int64_t width = area.width();
    const int64_t height = area.height();
    if (width > 0 && height > 0) {
      for (int64_t column = 0; column < width; ++column)
        forward_97_real_1d(current.values.data() + column, height, width, area.y0);
      for (int64_t row = 0; row < height; ++row)
        forward_97_real_1d(current.values.data() + row * width, width, 1, area.x0);
    }

    RealSubband bands[4];
    for (int b = 0; b < 4; ++b) {
      bands[b].band = static_cast<Band>(b);
      bands[b].level = level;
      bands[b].resolution = levels - level + 1;
      bands[b].area = band_area(area, bands[b].band);
      bands[b].values.assign(static_cast<size_t>(bands[b].area.area()), 0.0);
    }
    for (int64_t y = area.y0; y < area.y1; ++y) {
      for (int64_t x = area.x0; x < area.x1; ++x) {
        RealSubband& band = bands[static_cast<int>(band_of(x, y))];
        const int64_t bx = floor_div(x, 2) - band.area.x0;
        const int64_t by = floor_div(y, 2) - band.area.y0;
        band.values[static_cast<size_t>(by * band.area.width() + bx)] =
            current.values[static_cast<size_t>((y - area.y0) * width + (x - area.x0))];
      }
    }
    details.push_back({bands[1], bands[2], bands[3]});
    current.area = bands[0].area;
    current.values = std::move(bands[0].values);
  }

  std::vector<RealSubband> result;
  RealSubband lowest;
  lowest.band = Band::LL;
  lowest.level = levels;
  lowest.area = current.area;
  lowest.values = std::move(current.values);
  result.push_back(std::move(lowest));
  for (int level = levels; level >= 1; --level) {
    for (RealSubband& subband : details[static_cast<size_t>(level - 1)]) result.push_back(std::move(subband));
  }
  return result;
}

RealArray inverse_97_real(const std::vector<RealSubband>& subbands, const Rect& tile_component, int levels) {
  if (subbands.size() != static_cast<size_t>(1 + 3 * levels)) throw std::invalid_argument("subband count");
  RealArray current{subbands[0].area, subbands[0].values};
  for (int level = levels; level >= 1; --level) {
    const int64_t scale = int64_t{1} << (level - 1);
    const Rect area{ceil_div(tile_component.x0, scale), ceil_div(tile_component.y0, scale),
                    ceil_div(tile_component.x1, scale), ceil_div(tile_component.y1, scale)};
    const size_t first = 1 + 3 * static_cast<size_t>(levels - level);
    const Rect* areas[4] = {&current.area, &subbands[first].area, &subbands[first + 1].area, &subbands[first + 2].area};
    const std::vector<double>* values[4] = {&current.values, &subbands[first].values, &subbands[first + 1].values,
                                            &subbands[first + 2].values};
    for (int b = 0; b < 4; ++b) {
      if (!(*areas[b] == band_area(area, static_cast<Band>(b))))
        throw std::invalid_argument("subband area does not match the tile-component");
    }

    // 2D_INTERLEAVE, then HOR_SR and VER_SR
    const int64_t width = area.width();
    const int64_t height = area.height();
    RealArray merged{area, std::vector<double>(static_cast<size_t>(area.area()), 0.0)};
    for (int64_t y = area.y0; y < area.y1; ++y) {
      for (int64_t x = area.x0; x < area.x1; ++x) {
        const int b = static_cast<int>(band_of(x, y));
        const int64_t bx = floor_div(x, 2) - areas[b]->x0;
        const int64_t by = floor_div(y, 2) - areas[b]->y0;
        merged.values[static_cast<size_t>((y - area.y0) * width + (x - area.x0))] =
            (*values[b])[static_cast<size_t>(by * areas[b]->width() + bx)];
      }
    }
    if (width > 0 && height > 0) {
      for (int64_t row = 0; row < height; ++row)
        inverse_97_real_1d(merged.values.data() + row * width, width, 1, area.x0);
      for (int64_t column = 0; column < width; ++column)
        inverse_97_real_1d(merged.values.data() + column, height, width, area.y0);
    }
    current = std::move(merged);
  }
  return current;
}

}  // namespace fj::model
