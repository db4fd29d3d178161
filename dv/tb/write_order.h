#pragma once

#include "env.h"

void test_aw_waits_w(Env& env);
