#include "picture.h"

#include <cstdio>
#include <fstream>
#include <sstream>

bool find_clip(const std::string& list_path, const std::string& name, ClipInfo* clip,
               std::string* error) {
  std::ifstream list(list_path);
  if (!list) {
    *error = "cannot open clip list " + list_path;
    return false;
  }

  std::string line;
  while (std::getline(list, line)) {
    std::istringstream fields(line);
    std::string clip_name, size, format;
    int frames = 0;
    if (!(fields >> clip_name) || clip_name[0] == '#') continue;
    if (clip_name != name) continue;
    if (!(fields >> size >> frames >> format)) {
      *error = "clip list line for " + name + " is incomplete";
      return false;
    }
    clip->name = name;
    clip->frames = frames;
    if (std::sscanf(size.c_str(), "%dx%d", &clip->width, &clip->height) != 2) {
      *error = "bad clip size " + size;
      return false;
    }
    if (format == "yuv420p") {
      clip->bitdepth = 8;
    } else if (format == "yuv420p10le") {
      clip->bitdepth = 10;
    } else {
      *error = "unsupported clip format " + format;
      return false;
    }
    return true;
  }
  *error = "clip " + name + " is not in " + list_path;
  return false;
}

bool load_luma(const std::string& path, const ClipInfo& clip, int frame, altme::Plane* plane,
               std::string* error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    *error = "cannot open clip " + path;
    return false;
  }

  const uint64_t sample_bytes = clip.bitdepth > 8 ? 2 : 1;
  const uint64_t luma = uint64_t(clip.width) * clip.height;
  const uint64_t frame_bytes = luma * 3 / 2 * sample_bytes;
  file.seekg(0, std::ios::end);
  const uint64_t file_bytes = uint64_t(file.tellg());
  if (file_bytes != frame_bytes * clip.frames) {
    *error = path + " holds " + std::to_string(file_bytes) + " bytes, expected " +
             std::to_string(frame_bytes * clip.frames);
    return false;
  }
  if (frame < 0 || frame >= clip.frames) {
    *error = "clip " + clip.name + " has no frame " + std::to_string(frame);
    return false;
  }

  std::vector<uint8_t> bytes(luma * sample_bytes);
  file.seekg(std::streamoff(frame_bytes * frame));
  file.read(reinterpret_cast<char*>(bytes.data()), std::streamsize(bytes.size()));
  if (!file) {
    *error = "short read from " + path;
    return false;
  }

  plane->width = clip.width;
  plane->height = clip.height;
  plane->samples.resize(luma);
  for (uint64_t i = 0; i < luma; ++i) {
    plane->samples[i] = sample_bytes == 2 ? uint16_t(bytes[2 * i] | (bytes[2 * i + 1] << 8))
                                          : bytes[i];
    if (plane->samples[i] >> clip.bitdepth) {
      *error = path + " has a sample above its bit depth";
      return false;
    }
  }
  return true;
}

altme::Plane convert_plane(const altme::Plane& in, int in_depth, int out_depth, int width,
                           int height) {
  altme::Plane out;
  out.width = width;
  out.height = height;
  out.samples.resize(size_t(width) * height);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      unsigned sample = in.samples[size_t(y) * in.width + x];
      if (out_depth > in_depth) sample <<= out_depth - in_depth;
      if (out_depth < in_depth) sample >>= in_depth - out_depth;
      out.samples[size_t(y) * width + x] = uint16_t(sample);
    }
  }
  return out;
}

int stripe_count(int width) { return (width + 15) / 16; }

uint64_t stripe_bytes(int height, int bitdepth) {
  return uint64_t(height) * (bitdepth > 8 ? 20 : 16);
}

uint64_t stripe_image_bytes(int width, int height, int bitdepth, uint64_t pitch) {
  const uint64_t last = stripe_bytes(height, bitdepth);
  return uint64_t(stripe_count(width) - 1) * pitch + ((last + 31) & ~uint64_t(31));
}

std::vector<uint8_t> to_stripes(const altme::Plane& plane, int bitdepth, uint64_t pitch,
                                std::mt19937_64& fill) {
  std::vector<uint8_t> image(stripe_image_bytes(plane.width, plane.height, bitdepth, pitch));
  for (auto& byte : image) byte = uint8_t(fill());

  const uint64_t row_bytes = bitdepth > 8 ? 20 : 16;
  const unsigned limit = (1u << bitdepth) - 1;
  for (int stripe = 0; stripe < stripe_count(plane.width); ++stripe) {
    for (int y = 0; y < plane.height; ++y) {
      uint8_t* row = &image[stripe * pitch + y * row_bytes];
      unsigned samples[16];
      for (int i = 0; i < 16; ++i) {
        const int x = stripe * 16 + i;
        samples[i] = x < plane.width ? plane.samples[size_t(y) * plane.width + x]
                                     : unsigned(fill()) & limit;
      }
      if (bitdepth == 8) {
        for (int i = 0; i < 16; ++i) row[i] = uint8_t(samples[i]);
        continue;
      }
      for (int i = 0; i < 20; ++i) row[i] = 0;
      for (int i = 0; i < 16; ++i) {
        for (int bit = 0; bit < 10; ++bit) {
          const int position = 10 * i + bit;
          if ((samples[i] >> bit) & 1) row[position / 8] |= uint8_t(1u << (position % 8));
        }
      }
    }
  }
  return image;
}

altme::Plane from_stripes(const uint8_t* image, int width, int height, int bitdepth,
                          uint64_t pitch) {
  altme::Plane plane;
  plane.width = width;
  plane.height = height;
  plane.samples.resize(size_t(width) * height);

  const uint64_t row_bytes = bitdepth > 8 ? 20 : 16;
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      const uint8_t* row = image + uint64_t(x / 16) * pitch + uint64_t(y) * row_bytes;
      const int i = x % 16;
      unsigned sample = 0;
      if (bitdepth == 8) {
        sample = row[i];
      } else {
        for (int bit = 0; bit < 10; ++bit) {
          const int position = 10 * i + bit;
          sample |= unsigned((row[position / 8] >> (position % 8)) & 1) << bit;
        }
      }
      plane.samples[size_t(y) * width + x] = uint16_t(sample);
    }
  }
  return plane;
}
