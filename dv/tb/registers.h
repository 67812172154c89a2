#pragma once

#include <cstdint>

namespace reg {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kVersion = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00C;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kQueueWatermark = 0x018;
constexpr uint32_t kDebug = 0x01C;
constexpr uint32_t kOpC0 = 0x020;
constexpr uint32_t kOpC6 = 0x024;
constexpr uint32_t kOpC10 = 0x028;
constexpr uint32_t kPerfCtus = 0x030;
constexpr uint32_t kPerfBusy = 0x034;
constexpr uint32_t kRefBaseLo = 0x040;
constexpr uint32_t kRefBaseHi = 0x044;
constexpr uint32_t kCurBaseLo = 0x048;
constexpr uint32_t kCurBaseHi = 0x04C;
constexpr uint32_t kPitch = 0x050;
constexpr uint32_t kPicSize = 0x054;
constexpr uint32_t kCtuPos = 0x060;
constexpr uint32_t kCtuTag = 0x064;
constexpr uint32_t kLambda = 0x068;
constexpr uint32_t kMvp = 0x06C;
constexpr uint32_t kMode = 0x070;
constexpr uint32_t kPush = 0x074;

// CTRL
constexpr uint32_t kStop = 1u << 0;
constexpr uint32_t kPerfClear = 1u << 1;

// STATUS
constexpr uint32_t kIdle = 1u << 0;
constexpr uint32_t kQueueEmpty = 1u << 1;
constexpr uint32_t kQueueFull = 1u << 2;
constexpr int kQueueFreeShift = 8;
constexpr uint32_t kStatusReset = 0x00000803;

// IRQ_STATUS and IRQ_ENABLE
constexpr uint32_t kCtuDone = 1u << 0;
constexpr uint32_t kCtuError = 1u << 1;
constexpr uint32_t kQueueLow = 1u << 2;
constexpr uint32_t kOverflow = 1u << 3;

// MODE
constexpr int kSizesShift = 0;
constexpr int kSizeSelShift = 4;
constexpr int kCapShift = 8;
constexpr uint32_t kBitdepth10 = 1u << 16;
constexpr uint32_t kFmeSatd = 1u << 17;
constexpr uint32_t kFmeHalfQuarter = 1u << 18;

constexpr uint32_t kIdValue = 0x414D4531;
constexpr uint32_t kVersionValue = 0x00010001;
constexpr int kQueueDepth = 8;

}  // namespace reg
