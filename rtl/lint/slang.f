# Lint waivers for slang, each with its reason
