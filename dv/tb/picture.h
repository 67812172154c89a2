#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "alt_me_model.h"

struct ClipInfo {
  std::string name;
  int width = 0;
  int height = 0;
  int frames = 0;
  int bitdepth = 8;
};

bool find_clip(const std::string& list_path, const std::string& name, ClipInfo* clip,
               std::string* error);
bool load_luma(const std::string& path, const ClipInfo& clip, int frame, altme::Plane* plane,
               std::string* error);

// crop to width x height from the top left and rescale the samples to the bit depth
altme::Plane convert_plane(const altme::Plane& in, int in_depth, int out_depth, int width,
                           int height);

int stripe_count(int width);
uint64_t stripe_bytes(int height, int bitdepth);
uint64_t stripe_image_bytes(int width, int height, int bitdepth, uint64_t pitch);

// stripe image of a plane, gaps and samples beyond the width filled from fill
std::vector<uint8_t> to_stripes(const altme::Plane& plane, int bitdepth, uint64_t pitch,
                                std::mt19937_64& fill);
altme::Plane from_stripes(const uint8_t* image, int width, int height, int bitdepth,
                          uint64_t pitch);
