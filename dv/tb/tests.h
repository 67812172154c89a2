#pragma once

#include "harness.h"

void test_run(Harness& h);
void test_regs_reset(Harness& h);
void test_regs_access(Harness& h);
void test_irq_counters(Harness& h);
void test_queue_full(Harness& h);
void test_shadow(Harness& h);
void test_quiesce(Harness& h);
void test_reset_traffic(Harness& h);
void test_op_points(Harness& h);
void test_push_pop(Harness& h);
