# Transaction-level model of the engine
