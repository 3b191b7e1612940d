# slang lint waivers (-Wno-<name>), each with its reason
