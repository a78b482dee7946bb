// Lint waivers for slang, as options. Each waiver has its reason on the line above.
