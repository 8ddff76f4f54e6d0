// Interrupts with traps, flushes and back-to-back requests
