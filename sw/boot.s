; Reset entry: the self-test, then the application from here on.
.org 0
  B: call r63, selftest
  B: halt

.include "selftest.s"
