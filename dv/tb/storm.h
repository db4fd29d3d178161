#pragma once

#include "env.h"

void test_doorbell_storm(Env& env);
