#pragma once

#include "apb_requester.h"
#include "harness.h"

using ApbDriver = ApbRequester<Harness>;
