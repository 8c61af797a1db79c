# Recovery and removal at the asynchronous pins
# This is the timer's default, but it is set in every timed step, so that the
# repairs treat the release of reset as they treat setup and hold.
set ::sta_recovery_removal_checks_enabled 1
