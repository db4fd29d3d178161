#pragma once

#include "env.h"

// Groups closed from the given cycle on, from the group probe, printed beside a throughput
// figure. Fails when the probe reported none or when their segments do not add up to the
// blocks decoded. Returns the blocks a group.
double report_groups(Env& env, uint64_t since, uint64_t blocks);

void test_dispatch_hold(Env& env);
